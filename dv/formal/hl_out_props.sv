`include "hl_defs.vh"

// DATA_CHECK = 0 keeps the LLR lanes out of the proof: they are tied to zero
// and only the tone, flags and tlast identify and compare vectors, which
// keeps the output buffer small enough for a deep bound.
module hl_out_props #(
    parameter DATA_CHECK = 1,
    // last cycle after the admission for the LLR write, the cycle before the beat
    parameter DEADLINE = `HL_T_WR_LIN
) (
    input wire clk,
    input wire rst_n,

    input wire                       adm_i,
    input wire                       adm_tree_i,
    input wire                       llr_valid_i,
    input wire [      `HL_CTX_W-1:0] llr_ctx_free_i,
    input wire [ `HL_LLR_DATA_W-1:0] llr_data_i,
    input wire                       m_llr_tready,

    // sequence number of the watched vector, the same in every cycle
    input wire [`HL_SEQ_W-1:0] watch_i
);

  wire                       m_llr_tvalid;
  wire [ `HL_LLR_DATA_W-1:0] m_llr_tdata;
  wire [`HL_LLR_TUSER_W-1:0] m_llr_tuser;
  wire                       m_llr_tlast;
  wire                       sent_o;
  wire                       sent_bank_o;
  wire                       sent_tagged_o;

  // REFERENCE SEQUENCE NUMBERS
  // adm_seq: next to admit, wr_seq: next to write, exp_seq: next to leave
  reg [`HL_SEQ_W-1:0] adm_seq = 8'd0;
  reg [`HL_SEQ_W-1:0] wr_seq = 8'd0;
  reg [`HL_SEQ_W-1:0] exp_seq = 8'd0;
  reg [          7:0] credits_used = 8'd0;

  // the written vector carries wr_seq in its sequence field and in the low
  // bits of its tone and of its data
  wire [`HL_CTX_W-1:0] llr_ctx;
  assign llr_ctx = {llr_ctx_free_i[`HL_CTX_W-1:`HL_CTX_SEQ_LSB+`HL_SEQ_W], wr_seq,
                    llr_ctx_free_i[`HL_CTX_SEQ_LSB-1:`HL_CTX_TONE_LSB+8], wr_seq};

  wire [`HL_LLR_DATA_W-1:0] llr_data = DATA_CHECK ? llr_data_i : {`HL_LLR_DATA_W{1'b0}};
  wire [`HL_LLR_DATA_W-1:0] tdata = DATA_CHECK ? m_llr_tdata : {`HL_LLR_DATA_W{1'b0}};

  hl_out dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adm_i        (adm_i),
      .adm_tree_i   (adm_tree_i),
      .llr_valid_i  (llr_valid_i),
      .llr_ctx_i    (llr_ctx),
      .llr_data_i   (llr_data),
      .m_llr_tvalid (m_llr_tvalid),
      .m_llr_tready (m_llr_tready),
      .m_llr_tdata  (m_llr_tdata),
      .m_llr_tuser  (m_llr_tuser),
      .m_llr_tlast  (m_llr_tlast),
      .sent_o       (sent_o),
      .sent_bank_o  (sent_bank_o),
      .sent_tagged_o(sent_tagged_o)
  );

  wire hs = m_llr_tvalid && m_llr_tready;


  // WRITE DEADLINE
  // dl_out is high DEADLINE cycles after an admission; dl_cnt counts such
  // deadlines and wr_cnt counts writes, both since reset.
  reg  [DEADLINE-1:0] dl = {DEADLINE{1'b0}};
  reg  [         7:0] dl_cnt = 8'd0;
  reg  [         7:0] wr_cnt = 8'd0;
  wire                dl_out = dl[DEADLINE-1];

  // WATCHED VECTOR
  reg                       w_adm = 1'b0;
  reg                       w_wr = 1'b0;
  reg [                6:0] w_age = 7'd0;
  reg [ `HL_LLR_DATA_W-1:0] w_data;
  reg [`HL_LLR_TUSER_W-1:0] w_tuser;
  reg                       w_tlast;
  reg                       w_bank;
  reg                       w_tagged;

  // PREVIOUS CYCLE
  reg                       first = 1'b1;
  reg                       rst_n_q = 1'b0;
  reg                       adm_q = 1'b0;
  reg [      `HL_SEQ_W-1:0] watch_q = 8'd0;
  reg                       stall_q = 1'b0;
  reg [ `HL_LLR_DATA_W-1:0] tdata_q;
  reg [`HL_LLR_TUSER_W-1:0] tuser_q;
  reg                       tlast_q;

  always @(posedge clk) begin
    first   <= 1'b0;
    rst_n_q <= rst_n;
    adm_q   <= adm_i;
    watch_q <= watch_i;
    stall_q <= rst_n && m_llr_tvalid && !m_llr_tready;
    tdata_q <= tdata;
    tuser_q <= m_llr_tuser;
    tlast_q <= m_llr_tlast;
    if (!rst_n) begin
      adm_seq      <= 8'd0;
      wr_seq       <= 8'd0;
      exp_seq      <= 8'd0;
      credits_used <= 8'd0;
      dl           <= {DEADLINE{1'b0}};
      dl_cnt       <= 8'd0;
      wr_cnt       <= 8'd0;
      w_adm        <= 1'b0;
      w_wr         <= 1'b0;
      w_age        <= 7'd0;
    end else begin
      adm_seq      <= adm_seq + {7'd0, adm_i};
      wr_seq       <= wr_seq + {7'd0, llr_valid_i};
      exp_seq      <= exp_seq + {7'd0, hs};
      credits_used <= credits_used + {7'd0, adm_i} - {7'd0, sent_o};
      dl           <= {dl[DEADLINE-2:0], adm_i};
      dl_cnt       <= dl_cnt + {7'd0, dl_out};
      wr_cnt       <= wr_cnt + {7'd0, llr_valid_i};
      if (adm_i && adm_seq == watch_i) begin
        w_adm <= 1'b1;
        w_age <= 7'd1;
      end else if (w_adm && w_age != 7'd127) begin
        w_age <= w_age + 7'd1;
      end
      if (llr_valid_i && wr_seq == watch_i) begin
        w_wr     <= 1'b1;
        w_data   <= llr_data;
        w_tuser  <= {llr_ctx[`HL_CTX_ERR_BIT], llr_ctx[`HL_CTX_SOP_BIT],
                     llr_ctx[`HL_CTX_TONE_LSB+:`HL_TONE_W]};
        w_tlast  <= llr_ctx[`HL_CTX_TLAST_BIT];
        w_bank   <= llr_ctx[`HL_CTX_BANK_BIT];
        w_tagged <= llr_ctx[`HL_CTX_TAGGED_BIT];
      end
    end
  end

  wire [7:0] unwritten = adm_seq - wr_seq;
  wire [7:0] held = wr_seq - exp_seq;
  wire       w_head = w_adm && exp_seq == watch_i;

  // ASSUMPTIONS
  // the run starts in reset
  assume property (@(posedge clk) !first || !rst_n);
  // hl_rot_admit: at most one admission every two cycles
  assume property (@(posedge clk) !(adm_i && adm_q));
  // hl_rot_admit: a linear beat is admitted only below 32 outstanding
  assume property (@(posedge clk) !adm_i || credits_used < 8'd32);
  // hl_ctl refuses DET = 2 in this build, so every admitted vector is linear
  assume property (@(posedge clk) !adm_tree_i);
  // receive pipe: one write per admitted vector, in admission order, after
  // the admission cycle and no later than DEADLINE cycles after it
  assume property (@(posedge clk) !llr_valid_i || unwritten != 8'd0);
  assume property (@(posedge clk) !(rst_n && dl_out && !llr_valid_i && wr_cnt == dl_cnt));
  // the watched vector is one fixed vector
  assume property (@(posedge clk) first || watch_i == watch_q);

  // ORDER, NOTHING LOST OR DUPLICATED
  ap_in_order : assert property (@(posedge clk)
      !(rst_n && m_llr_tvalid && m_llr_tuser[7:0] != exp_seq));
  ap_only_written : assert property (@(posedge clk) !(rst_n && m_llr_tvalid && held == 8'd0));
  ap_payload : assert property (@(posedge clk)
      !(rst_n && m_llr_tvalid && w_head &&
        !(w_wr && tdata == w_data && m_llr_tuser == w_tuser && m_llr_tlast == w_tlast)));

  // TIMING
  ap_not_early : assert property (@(posedge clk)
      !(rst_n && m_llr_tvalid && w_head && w_age < `HL_LAT_LIN));
  ap_on_time : assert property (@(posedge clk)
      !(rst_n && w_head && w_age == `HL_LAT_LIN && !m_llr_tvalid));
  ap_stays_due : assert property (@(posedge clk)
      !(rst_n && w_head && w_age >= `HL_LAT_LIN && !m_llr_tvalid));

  // CREDIT RETURN
  ap_sent : assert property (@(posedge clk) !rst_n || sent_o == hs);
  ap_sent_ctx : assert property (@(posedge clk)
      !(rst_n && hs && w_head && (sent_bank_o != w_bank || sent_tagged_o != w_tagged)));

  // AXI4-STREAM HOLD AND RESET
  ap_hold : assert property (@(posedge clk)
      !(rst_n && stall_q && !(m_llr_tvalid && tdata == tdata_q &&
                               m_llr_tuser == tuser_q && m_llr_tlast == tlast_q)));
  ap_reset : assert property (@(posedge clk) !(m_llr_tvalid && !(rst_n && rst_n_q)));

  // REACHABILITY
  cp_on_time : cover property (@(posedge clk) rst_n && hs && w_head && w_age == `HL_LAT_LIN);
  cp_late : cover property (@(posedge clk) rst_n && hs && w_head && w_age == `HL_LAT_LIN + 3);
  cp_held : cover property (@(posedge clk) rst_n && held >= 8'd4);

endmodule
