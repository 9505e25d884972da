// Child enumerator of a parent below the root, where no point is excluded.
`include "hl_defs.vh"
`include "hl_enum.vh"

// The layout places every instance of a module as the same block, so these enumerators have a
// module of their own, apart from the root enumerator with its preselection.
module hl_enum_child (
    input  wire                               clk,
    input  wire [                `HL_B_W-1:0] b_re_i,
    input  wire [                `HL_B_W-1:0] b_im_i,
    input  wire [              `HL_ELV_W-1:0] level_i,
    output wire [           `HL_CHILDREN-1:0] live_o,
    output wire [`HL_CHILDREN*`HL_PART_W-1:0] part_o,
    output wire [ `HL_CHILDREN*`HL_SYM_W-1:0] sym_o
);

  hl_enum #(
      .CHILDREN(`HL_CHILDREN),
      .PRESEL  (0)
  ) u_enum (
      .clk     (clk),
      .b_re_i  (b_re_i),
      .b_im_i  (b_im_i),
      .level_i (level_i),
      .presel_i(1'b0),
      .live_o  (live_o),
      .part_o  (part_o),
      .sym_o   (sym_o)
  );

endmodule
