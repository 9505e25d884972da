// Front of a QR column step: input capture, pivot choice and the phase steps of its four rows.
`include "hl_defs.vh"

module hl_qrd_phase #(
    parameter STEP        = 0,
    parameter MAX_STREAMS = 4,
    parameter MAX_RX      = 4
) (
    input  wire                                                             clk,
    input  wire                                                             rst_n,
    input  wire [                                                      1:0] phase_i,
    input  wire [               4*(MAX_STREAMS-STEP+MAX_RX)*2*`HL_QR_W-1:0] rows_i,
    input  wire [                        (MAX_STREAMS-STEP)*`HL_NORM_W-1:0] norms_i,
    input  wire [                                 (MAX_STREAMS-STEP)*2-1:0] cols_i,
    input  wire [                                                      1:0] nss_m1_i,
    output wire [           (1+2*(MAX_STREAMS-1-STEP+MAX_RX))*`HL_QR_W-1:0] row_k_o,
    output wire [           (3+6*(MAX_STREAMS-1-STEP+MAX_RX))*`HL_QR_W-1:0] partner_o,
    output wire [                        (MAX_STREAMS-STEP)*`HL_NORM_W-1:0] norms_o,
    output wire [                                 (MAX_STREAMS-STEP)*2-1:0] cols_o,
    output wire [                                             `HL_QR_W-1:0] vec_x_o,
    output wire [                                             `HL_QR_W-1:0] vec_y_o,
    input  wire [                                             `HL_QR_W-1:0] vec_x_i,
    input  wire                                                             vec_flip_i,
    input  wire [                                          `HL_QR_ITER-1:0] vec_dir_i,
    output wire                                                             rot_flip_o,
    output wire [                                          `HL_QR_ITER-1:0] rot_dir_o,
    output wire [2*(MAX_STREAMS-1-STEP+((STEP>0)?MAX_RX : 1))*`HL_QR_W-1:0] rot_o,
    input  wire [2*(MAX_STREAMS-1-STEP+((STEP>0)?MAX_RX : 1))*`HL_QR_W-1:0] rot_i
);

  // A tone enters at local time 0 on phase 0. The pivot is in slot 0 from local time 3, and
  // row r of the step leaves the phase units at local time 16 + r.
  localparam QW = `HL_QR_W;
  localparam CW = 2 * QW;
  localparam NW = `HL_NORM_W;
  localparam ITER = `HL_QR_ITER;
  localparam NA = MAX_STREAMS - STEP;  // column slots at entry, pivot first after the reorder
  localparam NR = NA - 1;  // column slots left after this step
  localparam NB = MAX_RX;  // B entries of a row, one per receive chain
  localparam NI = NA + NB;  // entries of an entry row: column slots, then B
  localparam NE = NR + NB;  // rotated entries of a row
  localparam ROW_W = NI * CW;
  localparam PB_W = QW + NE * CW;  // phase result: real pivot entry, then rotated entries
  localparam PV_W = NA * 2 + NA * NW + 4 * ROW_W;

  // KNOWN ZEROS
  // B starts as the identity, and a Givens step gives both rows the union of their B columns,
  // so at the start of step k > 0 H row r holds B columns 0 to r only. Step 0 takes B as the
  // identity and H rows at or above MAX_RX as zero whatever rows_i holds there. Entries known
  // to be zero are not stored and not rotated.
  function integer least;
    input integer a;
    input integer b;
    least = (a < b) ? a : b;
  endfunction

  // live column entries of entry row q
  function integer in_a;
    input integer q;
    in_a = ((STEP == 0) && (q >= MAX_RX)) ? 0 : NA;
  endfunction

  // live B columns of entry row q, a prefix
  function integer in_b;
    input integer q;
    if (STEP == 0) in_b = 0;
    else if (STEP + q <= 3) in_b = least(NB, STEP + q + 1);
    else in_b = NB;
  endfunction

  function integer in_off;
    input integer q;
    integer p;
    begin
      in_off = 0;
      for (p = 0; p < q; p = p + 1) in_off = in_off + (in_a(p) + in_b(p)) * CW;
    end
  endfunction

  // phase result of row q: pivot and columns live, then B columns ph_blo to ph_blo + ph_bn - 1
  function integer ph_live;
    input integer q;
    ph_live = ((STEP == 0) && (q >= MAX_RX)) ? 0 : 1;
  endfunction

  function integer ph_blo;
    input integer q;
    ph_blo = (STEP == 0) ? q : 0;
  endfunction

  function integer ph_bn;
    input integer q;
    if (STEP == 0) ph_bn = (q < NB) ? 1 : 0;
    else ph_bn = in_b(q);
  endfunction

  function integer ph_w;
    input integer q;
    ph_w = ph_live(q) * (QW + NR * CW) + ph_bn(q) * CW;
  endfunction

  localparam PACK_W = in_off(4);
  localparam PVP_W = NA * 2 + NA * NW + PACK_W;

  // INPUT CAPTURE
  wire [ PACK_W-1:0] in_pack;
  wire [  PVP_W-1:0] in_capture;
  wire [4*ROW_W-1:0] in_rows;
  wire [   PV_W-1:0] in_bundle;
  genvar r, j, q;

  generate
    for (q = 0; q < 4; q = q + 1) begin : g_in_pack
      localparam A_N = in_a(q);
      localparam B_N = in_b(q);
      localparam OFF = in_off(q);
      if (A_N > 0) begin : g_cols
        assign in_pack[OFF+:A_N*CW] = rows_i[q*ROW_W+:A_N*CW];
        assign in_rows[q*ROW_W+:NA*CW] = in_capture[OFF+:NA*CW];
      end else begin : g_no_cols
        assign in_rows[q*ROW_W+:NA*CW] = {(NA * CW) {1'b0}};
        wire unused_cols = ^rows_i[q*ROW_W+:NA*CW];
      end
      if (B_N > 0) begin : g_lanes
        assign in_pack[OFF+A_N*CW+:B_N*CW] = rows_i[q*ROW_W+NA*CW+:B_N*CW];
        assign in_rows[q*ROW_W+NA*CW+:B_N*CW] = in_capture[OFF+A_N*CW+:B_N*CW];
      end
      if (B_N < NB) begin : g_zero_lanes
        assign in_rows[q*ROW_W+NA*CW+B_N*CW+:(NB-B_N)*CW] = {((NB - B_N) * CW) {1'b0}};
        wire unused_lanes = ^rows_i[q*ROW_W+NA*CW+B_N*CW+:(NB-B_N)*CW];
      end
    end
  endgenerate

  hl_qrd_fdelay #(
      .WIDTH (PVP_W),
      .FRAMES(1)
  ) u_in (
      .clk   (clk),
      .rst_n (rst_n),
      .load_i(phase_i == 2'd0),
      .data_i({cols_i, norms_i, in_pack}),
      .data_o(in_capture)
  );

  assign in_bundle = {in_capture[PACK_W+:NA*2+NA*NW], in_rows};

  // PIVOT SELECTION
  wire signed [NW-1:0] norm_in [0:3];
  wire        [   3:0] present;

  genvar s;
  generate
    for (s = 0; s < 4; s = s + 1) begin : g_present
      localparam integer RANK_SUM = STEP + s;
      localparam [2:0] COL_RANK = RANK_SUM[2:0];
      if (s < NA) begin : g_slot
        assign norm_in[s] = norms_i[s*NW+:NW];
        if (RANK_SUM == 0) begin : g_first
          assign present[s] = 1'b1;
        end else begin : g_later
          assign present[s] = ({1'b0, nss_m1_i} >= COL_RANK);
        end
      end else begin : g_none
        assign norm_in[s] = {NW{1'b0}};
        assign present[s] = 1'b0;
      end
    end
  endgenerate

  wire                unused_present = present[0];

  // Present slots form a prefix, so a present high slot implies a present low slot.
  wire                take_one = present[1] && (norm_in[1] < norm_in[0]);
  wire                take_three = present[3] && (norm_in[3] < norm_in[2]);

  reg                 pick_low_reg;
  reg                 pick_high_reg;
  reg                 present_high_reg;
  reg signed [NW-1:0] norm_low_reg;
  reg signed [NW-1:0] norm_high_reg;
  reg        [   1:0] pivot_slot_reg;
  reg                 pick_low_next;
  reg                 pick_high_next;
  reg                 present_high_next;
  reg signed [NW-1:0] norm_low_next;
  reg signed [NW-1:0] norm_high_next;
  reg        [   1:0] pivot_slot_next;

  always @(*) begin
    pick_low_next     = take_one;
    pick_high_next    = take_three;
    present_high_next = present[2];
    norm_low_next     = take_one ? norm_in[1] : norm_in[0];
    norm_high_next    = take_three ? norm_in[3] : norm_in[2];
    if (present_high_reg && (norm_high_reg < norm_low_reg)) pivot_slot_next = {1'b1, pick_high_reg};
    else pivot_slot_next = {1'b0, pick_low_reg};
  end

  always @(posedge clk) begin
    pick_low_reg     <= pick_low_next;
    pick_high_reg    <= pick_high_next;
    present_high_reg <= present_high_next;
    norm_low_reg     <= norm_low_next;
    norm_high_reg    <= norm_high_next;
    pivot_slot_reg   <= pivot_slot_next;
  end

  // PIVOT REORDER
  // New slot 0 takes the pivot, later slots keep their order.
  wire [   PV_W-1:0] pv_sorted;
  wire [  PVP_W-1:0] pv_pack;
  wire [  PVP_W-1:0] pv_capture;
  wire [4*ROW_W-1:0] pv_rows;
  wire [   PV_W-1:0] pv_bundle;
  generate
    for (j = 0; j < NA; j = j + 1) begin : g_slot_order
      localparam [1:0] SLOT = j;
      wire [1:0] source = (j == 0) ? pivot_slot_reg : ((pivot_slot_reg >= SLOT) ? SLOT - 2'd1 : SLOT);

      assign pv_sorted[4*ROW_W+NA*NW+j*2+:2] = in_bundle[4*ROW_W+NA*NW+source*2+:2];
      assign pv_sorted[4*ROW_W+j*NW+:NW]     = in_bundle[4*ROW_W+source*NW+:NW];
      for (r = 0; r < 4; r = r + 1) begin : g_row
        assign pv_sorted[r*ROW_W+j*CW+:CW] = in_bundle[r*ROW_W+source*CW+:CW];
      end
    end
    for (r = 0; r < 4; r = r + 1) begin : g_row_b
      assign pv_sorted[r*ROW_W+NA*CW+:NB*CW] = in_bundle[r*ROW_W+NA*CW+:NB*CW];
    end

    for (q = 0; q < 4; q = q + 1) begin : g_pv_pack
      localparam A_N = in_a(q);
      localparam B_N = in_b(q);
      localparam OFF = in_off(q);
      if (A_N > 0) begin : g_cols
        assign pv_pack[OFF+:A_N*CW] = pv_sorted[q*ROW_W+:A_N*CW];
        assign pv_rows[q*ROW_W+:NA*CW] = pv_capture[OFF+:NA*CW];
      end else begin : g_no_cols
        assign pv_rows[q*ROW_W+:NA*CW] = {(NA * CW) {1'b0}};
        wire unused_cols = ^pv_sorted[q*ROW_W+:NA*CW];
      end
      if (B_N > 0) begin : g_lanes
        assign pv_pack[OFF+A_N*CW+:B_N*CW] = pv_sorted[q*ROW_W+NA*CW+:B_N*CW];
        assign pv_rows[q*ROW_W+NA*CW+:B_N*CW] = pv_capture[OFF+A_N*CW+:B_N*CW];
      end
      if (B_N < NB) begin : g_zero_lanes
        assign pv_rows[q*ROW_W+NA*CW+B_N*CW+:(NB-B_N)*CW] = {((NB - B_N) * CW) {1'b0}};
        wire unused_lanes = ^pv_sorted[q*ROW_W+NA*CW+B_N*CW+:(NB-B_N)*CW];
      end
    end
  endgenerate

  assign pv_pack[PACK_W+:NA*2+NA*NW] = pv_sorted[4*ROW_W+:NA*2+NA*NW];

  hl_qrd_fdelay #(
      .WIDTH (PVP_W),
      .FRAMES(1)
  ) u_pv (
      .clk   (clk),
      .rst_n (rst_n),
      .load_i(phase_i == 2'd2),
      .data_i(pv_pack),
      .data_o(pv_capture)
  );

  assign pv_bundle = {pv_capture[PACK_W+:NA*2+NA*NW], pv_rows};

  // PHASE STEPS
  // Row r of the step is vectored at local time 3 + r and its rotations follow one cycle later.
  // In step 0 row r has the single B entry (1, 0) in column r, so one unit rotates that
  // constant for every row and each row takes its result into its own column.
  // The CORDIC units are instances of hl_qrd_core, so that a step can be laid out as a block
  // without them. vec_* and rot_* carry their operands and results, with u in the low half of
  // each rot_* entry.
  localparam PHASE_UNITS = (STEP == 0) ? NR + 1 : NE;
  localparam PO_W = QW + PHASE_UNITS * CW;
  localparam [QW-1:0] ONE = {{(QW - `HL_QR_F - 1) {1'b0}}, 1'b1, {`HL_QR_F{1'b0}}};
  wire [      1:0] phase_row = phase_i + 2'd1;
  wire [ROW_W-1:0] phase_in = pv_bundle[phase_row*ROW_W+:ROW_W];
  reg              phase_flip_reg;
  reg  [ ITER-1:0] phase_dir_reg;
  reg  [   QW-1:0] phase_x_reg;
  reg              phase_flip_next;
  reg  [ ITER-1:0] phase_dir_next;
  reg  [   QW-1:0] phase_x_next;
  wire [ PO_W-1:0] phase_out;

  assign vec_x_o = phase_in[0+:QW];
  assign vec_y_o = phase_in[QW+:QW];

  always @(*) begin
    phase_flip_next = vec_flip_i;
    phase_dir_next  = vec_dir_i;
    phase_x_next    = vec_x_i;
  end

  always @(posedge clk) begin
    phase_flip_reg <= phase_flip_next;
    phase_dir_reg  <= phase_dir_next;
    phase_x_reg    <= phase_x_next;
  end

  assign phase_out[0+:QW] = phase_x_reg;
  assign rot_flip_o = phase_flip_reg;
  assign rot_dir_o = phase_dir_reg;

  genvar e;
  generate
    for (e = 0; e < PHASE_UNITS; e = e + 1) begin : g_phase_rot
      if (e < NR || STEP > 0) begin : g_entry
        assign rot_o[e*CW+:CW] = phase_in[(e+1)*CW+:CW];
      end else begin : g_identity
        assign rot_o[e*CW+:CW] = {{QW{1'b0}}, ONE};
      end
      assign phase_out[QW+e*CW+:CW] = rot_i[e*CW+:CW];
    end

    if (STEP == 0) begin : g_identity_in
      wire unused_phase_in = ^phase_in[NA*CW+:NB*CW];
    end
  endgenerate

  // PHASE RESULTS
  // Rows leave the phase units at local time 16 + r and wait for their Givens step. Row r
  // is whole in the phase results on phase r.
  wire [PB_W-1:0] row_k_late;
  wire [PB_W-1:0] partner[0:2];

  generate
    for (q = 0; q < 4; q = q + 1) begin : g_result
      localparam LIVE = ph_live(q);
      localparam B_LO = least(ph_blo(q), NB);
      localparam B_N = ph_bn(q);
      localparam W = ph_w(q);
      localparam [1:0] LOAD_PHASE = q;
      wire [PB_W-1:0] row;

      if (W > 0) begin : g_keep
        wire [W-1:0] pack;
        wire [W-1:0] held;
        if (LIVE > 0) begin : g_cols
          assign pack[0+:QW+NR*CW] = phase_out[0+:QW+NR*CW];
          assign row[0+:QW+NR*CW]  = held[0+:QW+NR*CW];
        end
        if (B_N > 0) begin : g_lanes
          // step 0 keeps its single B result in unit NR
          localparam SOURCE = (STEP == 0) ? NR : NR + B_LO;
          assign pack[LIVE*(QW+NR*CW)+:B_N*CW] = phase_out[QW+SOURCE*CW+:B_N*CW];
          assign row[QW+(NR+B_LO)*CW+:B_N*CW]  = held[LIVE*(QW+NR*CW)+:B_N*CW];
        end

        if (q == 0) begin : g_row_k
          wire [W-1:0] early;

          hl_qrd_fdelay #(
              .WIDTH (W),
              .FRAMES(1)
          ) u_wait (
              .clk   (clk),
              .rst_n (rst_n),
              .load_i(phase_i == 2'd0),
              .data_i(pack),
              .data_o(early)
          );

          hl_qrd_fdelay #(
              .WIDTH (W),
              .FRAMES(1)
          ) u_late (
              .clk   (clk),
              .rst_n (rst_n),
              .load_i(phase_i == 2'd1),
              .data_i(early),
              .data_o(held)
          );
        end else begin : g_partner_wait
          hl_qrd_fdelay #(
              .WIDTH (W),
              .FRAMES(3 * q - 2)
          ) u_wait (
              .clk   (clk),
              .rst_n (rst_n),
              .load_i(phase_i == LOAD_PHASE),
              .data_i(pack),
              .data_o(held)
          );
        end
      end

      if (LIVE == 0) begin : g_zero_cols
        assign row[0+:QW+NR*CW] = {(QW + NR * CW) {1'b0}};
      end
      if (B_LO > 0) begin : g_zero_low
        assign row[QW+NR*CW+:B_LO*CW] = {(B_LO * CW) {1'b0}};
      end
      if (B_LO + B_N < NB) begin : g_zero_high
        assign row[QW+(NR+B_LO+B_N)*CW+:(NB-B_LO-B_N)*CW] = {((NB - B_LO - B_N) * CW) {1'b0}};
      end

      if (q == 0) begin : g_first_row
        assign row_k_late = row;
      end else begin : g_partner
        assign partner[q-1] = row;
      end
    end
  endgenerate

  assign row_k_o   = row_k_late;
  assign partner_o = {partner[2], partner[1], partner[0]};
  assign norms_o   = pv_bundle[4*ROW_W+:NA*NW];
  assign cols_o    = pv_bundle[4*ROW_W+NA*NW+:NA*2];

endmodule
