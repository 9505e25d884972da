`include "hl_defs.vh"

module tb_out #(
    parameter int MaxStreams = 4
);

  localparam int Seed = 20531;
  // A smaller build gets zero in the lanes past its streams, as hl_llr drives them.
  localparam int BuiltW = MaxStreams * (`HL_LLR_LANES / 4) * `HL_LLR_W;
  localparam logic [`HL_LLR_DATA_W-1:0] BuiltMask = (`HL_LLR_DATA_W)'({BuiltW{1'b1}});
  localparam longint Watchdog = 100000;
  localparam int LimitLin = `HL_LIMIT_LIN;
  localparam int LimitTree = `HL_LIMIT_TREE;

  typedef struct {
    longint                    due;
    logic [`HL_CTX_W-1:0]      ctx;
    logic [`HL_LLR_DATA_W-1:0] data;
  } vector_t;

  typedef struct {
    longint when;
    int     index;
  } write_t;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_req = 1'b0;  // applied with the other inputs of the next cycle

  always #5 clk = ~clk;

  logic                       adm;
  logic                       adm_tree;
  logic                       llr_valid;
  logic [      `HL_CTX_W-1:0] llr_ctx;
  logic [ `HL_LLR_DATA_W-1:0] llr_data;
  logic                       tready;
  wire                        tvalid;
  wire  [ `HL_LLR_DATA_W-1:0] tdata;
  wire  [`HL_LLR_TUSER_W-1:0] tuser;
  wire                        tlast;
  wire                        sent;
  wire                        sent_bank;
  wire                        sent_tagged;

  hl_out #(
      .MAX_STREAMS(MaxStreams)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adm_i        (adm),
      .adm_tree_i   (adm_tree),
      .llr_valid_i  (llr_valid),
      .llr_ctx_i    (llr_ctx),
      .llr_data_i   (llr_data),
      .m_llr_tvalid (tvalid),
      .m_llr_tready (tready),
      .m_llr_tdata  (tdata),
      .m_llr_tuser  (tuser),
      .m_llr_tlast  (tlast),
      .sent_o       (sent),
      .sent_bank_o  (sent_bank),
      .sent_tagged_o(sent_tagged)
  );

  // CHECKER UNDER A COLLISION
  logic                 probe_rst_n = 1'b0;
  logic                 probe_adm = 1'b0;
  logic                 probe_tree = 1'b0;
  logic                 probe_valid = 1'b0;
  logic [`HL_CTX_W-1:0] probe_ctx = '0;

  hl_out_checker #(
      .STOP_ON_ERROR(1'b0)
  ) u_probe (
      .clk          (clk),
      .rst_n        (probe_rst_n),
      .adm_i        (probe_adm),
      .adm_tree_i   (probe_tree),
      .llr_valid_i  (probe_valid),
      .llr_ctx_i    (probe_ctx),
      .llr_data_i   ('0),
      .m_llr_tvalid (1'b0),
      .m_llr_tready (1'b0),
      .m_llr_tdata  ('0),
      .m_llr_tuser  ('0),
      .m_llr_tlast  (1'b0),
      .sent_o       (1'b0),
      .sent_bank_o  (1'b0),
      .sent_tagged_o(1'b0)
  );

  // MODEL STATE
  vector_t vectors[$];  // every vector admitted since the last reset
  int head = 0;  // oldest vector not yet sent
  write_t writes[$];
  longint cycle = 0;
  longint last_adm = -10;
  longint last_tree = -1000;
  int seq = 0;
  int errors = 0;
  int beats = 0;
  int on_time = 0;
  int behind = 0;  // beats on time right after a late beat in the cycle before
  longint last_beat = -10;
  bit last_late = 1'b0;
  longint max_wait = 0;
  int held_peak = 0;
  bit in_reset = 1'b1;
  bit after_reset = 1'b0;

  // PHASE CONTROLS
  int admit_pct = 0;
  int tree_pct = 0;
  int ready_pct = 100;
  int ready_low = 0;  // with ready_period, tready low in the first ready_low cycles of each period
  int ready_period = 0;
  int delay_lin = 38;
  int delay_tree = 118;
  bit fill = 1'b0;  // admit as fast as the rules allow

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int outstanding();
    return vectors.size() - head;
  endfunction

  // STIMULUS
  task automatic drive_cycle();
    bit want_tree;
    bit allowed;
    adm = 1'b0;
    adm_tree = 1'b0;
    llr_valid = 1'b0;
    llr_ctx = {$urandom, $urandom};
    llr_data = '0;
    tready = ready_period != 0 ? (cycle % ready_period) >= ready_low : chance(ready_pct);

    if (rst_n && !after_reset && last_adm != cycle - 1 && (fill || chance(admit_pct))) begin
      want_tree = chance(tree_pct);
      allowed   = outstanding() < (want_tree ? LimitTree : LimitLin);
      if (!want_tree && cycle < last_tree + `HL_GAP_TREE_LIN) allowed = 1'b0;
      if (allowed) begin
        vector_t v;
        write_t  w;
        v.due = cycle + (want_tree ? `HL_LAT_TREE : `HL_LAT_LIN);
        v.ctx = {$urandom, $urandom};
        v.ctx[`HL_CTX_SEQ_LSB+:`HL_SEQ_W] = seq[`HL_SEQ_W-1:0];
        for (int k = 0; k < `HL_LLR_DATA_W / 32; k++) v.data[32*k+:32] = $urandom;
        v.data &= BuiltMask;
        vectors.push_back(v);
        w.when  = cycle + (want_tree ? delay_tree : delay_lin);
        w.index = vectors.size() - 1;
        writes.push_back(w);
        seq++;
        last_adm = cycle;
        if (want_tree) last_tree = cycle;
        adm = 1'b1;
        adm_tree = want_tree;
      end
    end

    if (writes.size() != 0 && writes[0].when == cycle) begin
      write_t w;
      w = writes.pop_front();
      llr_valid = 1'b1;
      llr_ctx = vectors[w.index].ctx;
      llr_data = vectors[w.index].data;
    end
  endtask

  // RESPONSE CHECK
  task automatic check_cycle();
    bit expect_valid;
    vector_t v;
    expect_valid = rst_n && !after_reset && outstanding() != 0 && cycle >= vectors[head].due;
    if (tvalid !== expect_valid) begin
      errors++;
      $display("ERROR cycle %0d: tvalid %b, expected %b", cycle, tvalid, expect_valid);
    end
    if (tvalid === 1'b1 && expect_valid) begin
      v = vectors[head];
      if (tdata !== v.data ||
          tuser[`HL_OUT_TONE_LSB+:`HL_TONE_W] !== v.ctx[`HL_CTX_TONE_LSB+:`HL_TONE_W] ||
          tuser[`HL_OUT_SOP_BIT] !== v.ctx[`HL_CTX_SOP_BIT] ||
          tuser[`HL_OUT_ERR_BIT] !== v.ctx[`HL_CTX_ERR_BIT] ||
          tlast !== v.ctx[`HL_CTX_TLAST_BIT]) begin
        errors++;
        $display("ERROR cycle %0d: payload of vector %0d differs", cycle, head);
      end
      if (sent !== tready) begin
        errors++;
        $display("ERROR cycle %0d: sent_o %b with tready %b", cycle, sent, tready);
      end
      if (tready) begin
        if (sent_bank !== v.ctx[`HL_CTX_BANK_BIT] || sent_tagged !== v.ctx[`HL_CTX_TAGGED_BIT]) begin
          errors++;
          $display("ERROR cycle %0d: sent bank or tag of vector %0d differs", cycle, head);
        end
        beats++;
        if (cycle == v.due) on_time++;
        if (cycle == v.due && last_late && last_beat == cycle - 1) behind++;
        last_late = cycle != v.due;
        last_beat = cycle;
        if (cycle - v.due > max_wait) max_wait = cycle - v.due;
        head++;
      end
    end else if (sent !== 1'b0) begin
      errors++;
      $display("ERROR cycle %0d: sent_o without a beat", cycle);
    end
    if (vectors.size() - head > held_peak) held_peak = vectors.size() - head;
  endtask

  task automatic run(longint cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      cycle++;
      rst_n = rst_req;
      after_reset = in_reset;
      in_reset = !rst_n;
      drive_cycle();
      @(negedge clk);
      check_cycle();
    end
  endtask

  task automatic drop_all();
    vectors.delete();
    writes.delete();
    head = 0;
  endtask

  tb_unit_watchdog #(.LIMIT(Watchdog)) u_watchdog (.clk(clk));

  // SEQUENCE
  initial begin
    int stall_held;
    process::self().srandom(Seed);
    adm = 1'b0;
    adm_tree = 1'b0;
    llr_valid = 1'b0;
    llr_ctx = '0;
    llr_data = '0;
    tready = 1'b0;

    rst_req = 1'b0;
    run(4);
    rst_req   = 1'b1;

    // LINEAR ONLY, RANDOM READY
    admit_pct = 60;
    tree_pct  = 0;
    ready_pct = 80;
    run(3000);

    // MIXED CLASSES
    tree_pct  = 30;
    ready_pct = 60;
    run(6000);

    // WRITES AT THE PIPE SCHEDULE
    // Each write comes in the cycle before its beat is due, the latest the pipe allows.
    delay_lin  = `HL_T_WR_LIN;
    delay_tree = `HL_T_WR_TREE;
    ready_pct  = 90;
    run(6000);

    // SHORT PIPE DELAYS
    delay_lin  = 20;
    delay_tree = 100;
    tree_pct   = 20;
    ready_pct  = 40;
    run(4000);
    delay_lin  = `HL_T_WR_LIN;
    delay_tree = `HL_T_WR_TREE;

    // ONE VECTOR AT A TIME
    // Every write delay from the cycle after the admission to the cycle before the beat, into
    // an empty buffer, with ready low for up to three cycles around the due cycle.
    admit_pct = 0;
    ready_pct = 100;
    run(300);
    for (int tree = 0; tree < 2; tree++) begin
      int latency;
      latency  = tree ? `HL_LAT_TREE : `HL_LAT_LIN;
      tree_pct = tree ? 100 : 0;
      for (int delay = 1; delay < latency; delay++) begin
        int on_time_before;
        if (tree) delay_tree = delay;
        else delay_lin = delay;
        on_time_before = on_time;
        ready_pct = 100;
        admit_pct = 100;
        run(1);
        admit_pct = 0;
        run(latency - 1 - (delay % 4));
        ready_pct = 0;
        run(delay % 4);
        ready_pct = 100;
        run(8);
        if (delay % 4 == 0 && on_time != on_time_before + 1) begin
          errors++;
          $display("ERROR: vector written %0d cycles after admission left late", delay);
        end
      end
      run(`HL_GAP_TREE_LIN);
    end
    delay_lin  = `HL_T_WR_LIN;
    delay_tree = `HL_T_WR_TREE;

    // READY DROPS AT FULL RATE
    // Admission at every other cycle with ready low for one to four cycles in each period, so
    // that the head is taken or held in every phase of the fetch ahead of it.
    tree_pct = 0;
    fill = 1'b1;
    for (int low = 1; low <= 4; low++) begin
      for (int period = low + 1; period <= low + 6; period++) begin
        ready_low = low;
        ready_period = period;
        run(400);
      end
    end
    fill = 1'b0;
    ready_period = 0;
    ready_pct = 100;
    run(200);
    if (behind == 0) begin
      errors++;
      $display("ERROR: no beat left on time right behind a late one");
    end

    // STALL WITH 64 HELD
    admit_pct  = 0;
    ready_pct  = 100;
    run(200);
    ready_pct = 0;
    tree_pct = 0;
    fill = 1'b1;
    run(40);
    tree_pct = 100;
    run(120);
    fill = 1'b0;
    run(200);
    stall_held = outstanding();
    if (stall_held != `HL_CREDITS || tvalid !== 1'b1) begin
      errors++;
      $display("ERROR: stall holds %0d vectors, tvalid %b", stall_held, tvalid);
    end
    ready_pct = 100;
    run(`HL_CREDITS);
    if (outstanding() != 0) begin
      errors++;
      $display("ERROR: %0d vectors left after the release", outstanding());
    end

    // FULL BUFFER, ONE BEAT AT A TIME
    // Tree vectors refill the buffer as each beat leaves, so it wraps while holding 63 or 64.
    ready_pct = 0;
    tree_pct = 100;
    fill = 1'b1;
    run(300);
    ready_low = 47;
    ready_period = 48;
    run(48 * 80);
    if (outstanding() < `HL_CREDITS - 1) begin
      errors++;
      $display("ERROR: full buffer holds only %0d vectors", outstanding());
    end
    fill = 1'b0;
    ready_period = 0;
    ready_pct = 100;
    run(300);
    tree_pct = 0;

    // LONG STALLS UNDER LOAD
    admit_pct = 70;
    tree_pct  = 30;
    for (int burst = 0; burst < 20; burst++) begin
      ready_pct = 0;
      run(150 + ($urandom % 100));
      ready_pct = 70;
      run(100 + ($urandom % 100));
    end

    // RESET WITH VECTORS IN FLIGHT
    for (int round = 0; round < 4; round++) begin
      ready_pct = 30;
      run(300 + ($urandom % 200));
      $display("reset with %0d vectors outstanding, %0d writes pending", outstanding(),
               writes.size());
      rst_req = 1'b0;
      drop_all();
      run(1 + ($urandom % 3));
      rst_req = 1'b1;
      run(1);
      ready_pct = 70;
      run(1500);
    end

    // DRAIN
    admit_pct = 0;
    ready_pct = 100;
    run(300);
    if (outstanding() != 0) begin
      errors++;
      $display("ERROR: %0d vectors never left", outstanding());
    end

    // CHECKER CATCHES A TREE TO LINEAR COLLISION
    @(negedge clk);
    probe_rst_n = 1'b1;
    probe_adm   = 1'b1;
    probe_tree  = 1'b1;
    @(negedge clk);
    probe_adm = 1'b0;
    @(negedge clk);
    probe_adm  = 1'b1;
    probe_tree = 1'b0;
    @(negedge clk);
    probe_adm = 1'b0;
    repeat (30) @(negedge clk);
    probe_valid = 1'b1;
    probe_ctx[`HL_CTX_SEQ_LSB+:`HL_SEQ_W] = 8'd1;
    @(negedge clk);
    probe_ctx[`HL_CTX_SEQ_LSB+:`HL_SEQ_W] = 8'd2;
    @(negedge clk);
    probe_valid = 1'b0;
    repeat (2) @(negedge clk);
    if (u_probe.errors == 0) begin
      errors++;
      $display("ERROR: checker missed adjacent LLR writes");
    end else begin
      $display("checker flagged the collision as expected (%0d reports)", u_probe.errors);
    end
    if (u_dut.u_out_checker.errors != 0) begin
      errors++;
      $display("ERROR: bound checker reported %0d errors", u_dut.u_out_checker.errors);
    end

    $display("FIGURE out MAX_STREAMS=%0d beats %0d on_time %0d behind %0d max_wait %0d held_peak %0d",
             MaxStreams, beats, on_time, behind, max_wait, held_peak);
    if (errors == 0 && beats > 1000) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d errors, %0d beats", errors, beats);
    $finish;
  end

endmodule
