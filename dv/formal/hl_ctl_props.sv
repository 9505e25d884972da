`include "hl_defs.vh"

// Two copies of hl_ctl see the same inputs, except that copy b does not see
// the transfers picked by hide_i. A hidden transfer must complete with
// PSLVERR in copy a, and then both copies must stay indistinguishable at
// every output: such an access changed no register.
module hl_ctl_props #(
    parameter K_MAX      = 8,
    parameter BANK_TONES = 256
) (
    input wire clk,
    input wire rst_n,

    input wire                      s_apb_psel,
    input wire                      s_apb_penable,
    input wire                      s_apb_pwrite,
    input wire [`HL_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`HL_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [               3:0] s_apb_pstrb,
    input wire [               2:0] s_apb_pprot,
    input wire                      hide_i,

    input wire                       sop_admit_i,
    input wire [   `HL_STATUS_W-1:0] event_i,
    input wire                       inc_sat_in_i,
    input wire                       inc_sat_rot_i,
    input wire                       inc_sat_llr_i,
    input wire                       inc_clamp_i,
    input wire                       inc_rank_i,
    input wire                       inc_err_vec_i,
    input wire [2*`HL_BANK_ST_W-1:0] bank_state_i,
    input wire [ 2*`HL_SET_ID_W-1:0] bank_set_i
);

  wire [`HL_APB_DATA_W-1:0] prdata_a, prdata_b;
  wire                      pready_a, pready_b;
  wire                      pslverr_a, pslverr_b;
  wire [      `HL_MW_W-1:0] mode_next_a, mode_next_b;
  wire [      `HL_MW_W-1:0] mode_active_a, mode_active_b;
  wire [              15:0] swap_wait_a, swap_wait_b;
  wire                      irq_a, irq_b;

  hl_ctl #(
      .K_MAX     (K_MAX),
      .BANK_TONES(BANK_TONES)
  ) u_a (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (prdata_a),
      .s_apb_pready (pready_a),
      .s_apb_pslverr(pslverr_a),
      .mode_next_o  (mode_next_a),
      .mode_active_o(mode_active_a),
      .sop_admit_i  (sop_admit_i),
      .swap_wait_o  (swap_wait_a),
      .event_i      (event_i),
      .inc_sat_in_i (inc_sat_in_i),
      .inc_sat_rot_i(inc_sat_rot_i),
      .inc_sat_llr_i(inc_sat_llr_i),
      .inc_clamp_i  (inc_clamp_i),
      .inc_rank_i   (inc_rank_i),
      .inc_err_vec_i(inc_err_vec_i),
      .bank_state_i (bank_state_i),
      .bank_set_i   (bank_set_i),
      .irq          (irq_a)
  );

  hl_ctl #(
      .K_MAX     (K_MAX),
      .BANK_TONES(BANK_TONES)
  ) u_b (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel && !hide_i),
      .s_apb_penable(s_apb_penable && !hide_i),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (prdata_b),
      .s_apb_pready (pready_b),
      .s_apb_pslverr(pslverr_b),
      .mode_next_o  (mode_next_b),
      .mode_active_o(mode_active_b),
      .sop_admit_i  (sop_admit_i),
      .swap_wait_o  (swap_wait_b),
      .event_i      (event_i),
      .inc_sat_in_i (inc_sat_in_i),
      .inc_sat_rot_i(inc_sat_rot_i),
      .inc_sat_llr_i(inc_sat_llr_i),
      .inc_clamp_i  (inc_clamp_i),
      .inc_rank_i   (inc_rank_i),
      .inc_err_vec_i(inc_err_vec_i),
      .bank_state_i (bank_state_i),
      .bank_set_i   (bank_set_i),
      .irq          (irq_b)
  );

  // APB PHASES
  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire done = access && pready_a;
  wire wr_done = done && s_apb_pwrite;
  wire rd_done = done && !s_apb_pwrite;

  // PREVIOUS CYCLE
  reg                      first = 1'b1;
  reg                      setup_q = 1'b0;
  reg                      wait_q = 1'b0;
  reg                      hide_q = 1'b0;
  reg                      pwrite_q = 1'b0;
  reg [`HL_APB_ADDR_W-1:0] paddr_q = {`HL_APB_ADDR_W{1'b0}};
  reg [`HL_APB_DATA_W-1:0] pwdata_q = {`HL_APB_DATA_W{1'b0}};
  reg [               3:0] pstrb_q = 4'd0;
  reg [               2:0] pprot_q = 3'd0;
  reg [      `HL_MW_W-1:0] mode_next_q = {`HL_MW_W{1'b0}};

  // ARMED FLAG AS THE SPECIFICATION DEFINES IT
  // a write to CTRL with byte 0 enabled arms on COMMIT alone and disarms on
  // CANCEL; without byte 0 the merged value is the register itself, which
  // changes nothing. An admitted sop disarms unless a commit meets it.
  wire ctrl_wr = wr_done && s_apb_paddr == `HL_REG_CTRL && s_apb_pstrb[0];
  wire commit = ctrl_wr && s_apb_pwdata[0] && !s_apb_pwdata[1];
  wire cancel = ctrl_wr && s_apb_pwdata[1];
  reg  armed = 1'b0;
  reg  armed_q = 1'b0;
  reg  hidden_seen = 1'b0;

  always @(posedge clk) begin
    first       <= 1'b0;
    setup_q     <= setup;
    wait_q      <= access && !pready_a;
    hide_q      <= hide_i;
    pwrite_q    <= s_apb_pwrite;
    paddr_q     <= s_apb_paddr;
    pwdata_q    <= s_apb_pwdata;
    pstrb_q     <= s_apb_pstrb;
    pprot_q     <= s_apb_pprot;
    mode_next_q <= mode_next_a;
    armed_q     <= armed;
    if (hide_i && done) hidden_seen <= 1'b1;
    if (!rst_n) armed <= 1'b0;
    else if (commit) armed <= 1'b1;
    else if (cancel) armed <= 1'b0;
    else if (sop_admit_i) armed <= 1'b0;
  end

  wire pend_addr = s_apb_paddr == `HL_REG_MODE || s_apb_paddr == `HL_REG_MODULATION ||
                   s_apb_paddr == `HL_REG_LLR;

  // ASSUMPTIONS
  // the run starts in reset
  assume property (@(posedge clk) !first || !rst_n);
  // APB4 master: an access phase follows a setup phase or a waited access
  // phase with the same transfer, and a read has no strobes
  assume property (@(posedge clk) !s_apb_penable || s_apb_psel);
  assume property (@(posedge clk) !(setup_q && !access));
  assume property (@(posedge clk) !(access && !setup_q && !wait_q));
  assume property (@(posedge clk)
      !(access && (s_apb_pwrite != pwrite_q || s_apb_paddr != paddr_q ||
                   s_apb_pstrb != pstrb_q || s_apb_pprot != pprot_q ||
                   (s_apb_pwrite && s_apb_pwdata != pwdata_q))));
  assume property (@(posedge clk) !(s_apb_psel && !s_apb_pwrite && s_apb_pstrb != 4'd0));
  // only whole transfers are hidden, and only those that end with PSLVERR
  assume property (@(posedge clk) !(hide_i && !s_apb_psel));
  assume property (@(posedge clk) !(access && hide_i != hide_q));
  assume property (@(posedge clk) !(hide_i && done && !pslverr_a));

  // PSLVERR ACCESSES CHANGE NO REGISTER
  ap_same_mode_next : assert property (@(posedge clk) first || mode_next_a == mode_next_b);
  ap_same_mode_active : assert property (@(posedge clk) first || mode_active_a == mode_active_b);
  ap_same_swap_wait : assert property (@(posedge clk) first || swap_wait_a == swap_wait_b);
  ap_same_irq : assert property (@(posedge clk) first || irq_a == irq_b);
  ap_same_read : assert property (@(posedge clk)
      first || hide_i || !done ||
      (prdata_a == prdata_b && pready_a == pready_b && pslverr_a == pslverr_b));

  // PENDING SET WHILE ARMED
  ap_pending_stable : assert property (@(posedge clk)
      !(armed_q && armed && mode_next_a != mode_next_q));
  ap_pending_refused : assert property (@(posedge clk)
      !(armed && wr_done && pend_addr && !pslverr_a));
  ap_next_active : assert property (@(posedge clk)
      first || armed || mode_next_a == mode_active_a);
  ap_ctrl_read : assert property (@(posedge clk)
      !(rd_done && s_apb_paddr == `HL_REG_CTRL && prdata_a != {31'd0, armed}));
  ap_mode_read : assert property (@(posedge clk)
      !(rd_done && armed && s_apb_paddr == `HL_REG_MODE &&
        prdata_a != {27'd0, mode_next_a[`HL_MW_PRESEL_BIT], mode_next_a[`HL_MW_KSEL_LSB+:2],
                     mode_next_a[`HL_MW_DET_LSB+:2]}));
  ap_modul_read : assert property (@(posedge clk)
      !(rd_done && armed && s_apb_paddr == `HL_REG_MODULATION &&
        prdata_a != {20'd0, mode_next_a[`HL_MW_MOD_LSB+:12]}));
  ap_llr_read : assert property (@(posedge clk)
      !(rd_done && armed && s_apb_paddr == `HL_REG_LLR &&
        prdata_a != {17'd0, mode_next_a[`HL_MW_CLIP_LSB+:`HL_CLIP_W],
                     mode_next_a[`HL_MW_SCALE_LSB+:`HL_SCALE_W]}));

  // LEGAL MODE WORDS
  // DET = 3 and a KSEL whose K = 4(KSEL+1) is above K_MAX never reach a mode word.
  wire [1:0] next_det = mode_next_a[`HL_MW_DET_LSB+:2];
  wire [1:0] next_ksel = mode_next_a[`HL_MW_KSEL_LSB+:2];
  wire [1:0] active_det = mode_active_a[`HL_MW_DET_LSB+:2];
  wire [1:0] active_ksel = mode_active_a[`HL_MW_KSEL_LSB+:2];
  // a MODE write with byte 0 enabled replaces every field
  wire mode_wr = wr_done && s_apb_paddr == `HL_REG_MODE && s_apb_pstrb[0] && !armed;
  wire [3:0] mode_merged = s_apb_pwdata[3:0];

  ap_next_legal : assert property (@(posedge clk)
      first || (next_det != 2'd3 && 4 * ({30'd0, next_ksel} + 1) <= K_MAX));
  ap_active_legal : assert property (@(posedge clk)
      first || (active_det != 2'd3 && 4 * ({30'd0, active_ksel} + 1) <= K_MAX));
  ap_mode_refused : assert property (@(posedge clk)
      !(mode_wr && (mode_merged[1:0] == 2'd3 || 4 * ({30'd0, mode_merged[3:2]} + 1) > K_MAX)
        && !pslverr_a));
  ap_mode_taken : assert property (@(posedge clk)
      !(mode_wr && mode_merged[1:0] != 2'd3 && 4 * ({30'd0, mode_merged[3:2]} + 1) <= K_MAX
        && pslverr_a));

  // REACHABILITY
  cp_kbest_active : cover property (@(posedge clk) active_det == 2'd2 && active_ksel != 2'd0);
  cp_ksel_refused : cover property (@(posedge clk)
      mode_wr && mode_merged[1:0] == 2'd0 && mode_merged[3:2] == 2'd3 && pslverr_a);
  cp_hidden : cover property (@(posedge clk) hide_i && done && s_apb_pwrite && pend_addr && armed);
  cp_hidden_read : cover property (@(posedge clk) hide_i && done && !s_apb_pwrite);
  cp_read_after : cover property (@(posedge clk)
      hidden_seen && !hide_i && rd_done && s_apb_paddr == `HL_REG_LLR);
  cp_armed_use : cover property (@(posedge clk) armed && sop_admit_i);

endmodule
