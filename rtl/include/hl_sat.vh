// Saturating narrowing functions, each declared inside a module by a one-line macro call.
`ifndef HL_SAT_VH
`define HL_SAT_VH

// 2^(OUT_W-1) - 1 in IN_W bits
`define HL_SAT_MAX(IN_W, OUT_W) {{((IN_W) + 1 - (OUT_W)) {1'b0}}, {((OUT_W) - 1) {1'b1}}}

// sat(value, OUT_W): signed IN_W bits clamped to +-(2^(OUT_W-1) - 1)
`define HL_SAT_SIGNED(NAME, IN_W, OUT_W) \
  function automatic [(OUT_W)-1:0] NAME; \
    input [(IN_W)-1:0] value; \
    begin \
      if ($signed(value) > $signed(`HL_SAT_MAX(IN_W, OUT_W))) begin \
        NAME = {1'b0, {((OUT_W) - 1) {1'b1}}}; \
      end else if ($signed(value) < -$signed(`HL_SAT_MAX(IN_W, OUT_W))) begin \
        NAME = {1'b1, {((OUT_W) - 2) {1'b0}}, 1'b1}; \
      end else begin \
        NAME = value[(OUT_W)-1:0]; \
      end \
    end \
  endfunction

// min(value, 2^(OUT_W-1) - 1) of a signed value that is never negative
`define HL_SAT_HIGH(NAME, IN_W, OUT_W) \
  function automatic [(OUT_W)-1:0] NAME; \
    input [(IN_W)-1:0] value; \
    begin \
      if ($signed(value) > $signed(`HL_SAT_MAX(IN_W, OUT_W))) begin \
        NAME = {1'b0, {((OUT_W) - 1) {1'b1}}}; \
      end else begin \
        NAME = value[(OUT_W)-1:0]; \
      end \
    end \
  endfunction

// usat(value, OUT_W - 1): signed IN_W bits clamped to 0 .. 2^(OUT_W-1) - 1
`define HL_SAT_UNSIGNED(NAME, IN_W, OUT_W) \
  function automatic [(OUT_W)-1:0] NAME; \
    input [(IN_W)-1:0] value; \
    begin \
      if (value[(IN_W)-1]) begin \
        NAME = {(OUT_W) {1'b0}}; \
      end else if (value[(IN_W)-2:(OUT_W)-1] != {((IN_W) - (OUT_W)) {1'b0}}) begin \
        NAME = {1'b0, {((OUT_W) - 1) {1'b1}}}; \
      end else begin \
        NAME = value[(OUT_W)-1:0]; \
      end \
    end \
  endfunction

`endif
