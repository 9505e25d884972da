`include "hl_defs.vh"

module tb_lin #(
    parameter int MaxStreams = 4
);

  localparam int Seed = 4409;
  localparam int MaxVectors = 20000;
  localparam int MaxLatency = 20;
  localparam int StimW = `HL_RGRP_W + `HL_YR_W + `HL_CTX_W;
  localparam int ExpW = 285;
  localparam int EstAt = `HL_T_EST - `HL_T_VEC;
  localparam int ResetAt = 5000;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                    vec_valid = 1'b0;
  logic [   `HL_CTX_W-1:0] vec_ctx = '0;
  logic [    `HL_YR_W-1:0] vec_yr = '0;
  logic [  `HL_RGRP_W-1:0] vec_rgrp = '0;
  wire                     est_valid;
  wire  [   `HL_CTX_W-1:0] est_ctx;
  wire  [ `HL_EST_U_W-1:0] est_u;
  wire  [`HL_EST_GL_W-1:0] est_gl;
  wire  [  `HL_PERM_W-1:0] est_perm;
  wire                     ev_sat_rot;

  hl_lin #(
      .MAX_STREAMS(MaxStreams)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .vec_valid_i (vec_valid),
      .vec_ctx_i   (vec_ctx),
      .vec_yr_i    (vec_yr),
      .vec_rgrp_i  (vec_rgrp),
      .est_valid_o (est_valid),
      .est_ctx_o   (est_ctx),
      .est_u_o     (est_u),
      .est_gl_o    (est_gl),
      .est_perm_o  (est_perm),
      .ev_sat_rot_o(ev_sat_rot)
  );

  // VECTORS
  logic   [StimW-1:0] stim           [MaxVectors];
  logic   [ ExpW-1:0] expected       [MaxVectors];
  int                 count;
  int                 fail_count = 0;
  longint             cycle = 0;
  longint             sent_at        [         $];
  int                 sent_index     [         $];
  int                 checked = 0;
  int                 dropped = 0;
  longint             latency = -1;
  int                 sat_events = 0;
  int                 gl_full = 0;

  task automatic fail(string msg);
    fail_count++;
    if (fail_count <= 20) $display("ERROR cycle %0d %s", cycle, msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // OUTPUT CHECK
  always @(posedge clk) begin
    if (rst_n && ev_sat_rot && !est_valid) fail("ev_sat_rot_o without est_valid_o");
    if (rst_n && est_valid) begin
      if (sent_index.size() == 0) begin
        fail("est_valid_o without a vector in flight");
      end else begin
        automatic int index = sent_index.pop_front();
        automatic longint start = sent_at.pop_front();
        automatic logic [ExpW-1:0] exp = expected[index];
        automatic logic [3:0] mask = exp[283:280];
        automatic logic [StimW-1:0] in = stim[index];
        if (latency < 0) latency = cycle - start;
        if (cycle - start != latency)
          fail($sformatf("vector %0d latency %0d, first was %0d", index, cycle - start, latency));
        if (est_ctx !== in[`HL_CTX_W-1:0]) fail($sformatf("vector %0d ctx %h", index, est_ctx));
        if (est_perm !== exp[279:272])
          fail($sformatf("vector %0d perm %h expected %h", index, est_perm, exp[279:272]));
        if (est_gl !== exp[271:144])
          fail($sformatf("vector %0d gl %h expected %h", index, est_gl, exp[271:144]));
        for (int i = 0; i < 4; i++) if (est_gl[32*i+:32] == '1) gl_full++;
        for (int i = 0; i < 4; i++) begin
          if (i >= MaxStreams && est_u[36*i+:36] !== '0)
            fail($sformatf("vector %0d absent stream %0d u %h", index, i, est_u[36*i+:36]));
          if (mask[i] && est_u[36*i+:36] !== exp[36*i+:36]) begin
            fail($sformatf(
                 "vector %0d stream %0d u %h expected %h", index, i, est_u[36*i+:36], exp[36*i+:36]
                 ));
          end
        end
        if (ev_sat_rot !== exp[284])
          fail($sformatf("vector %0d ev_sat_rot_o %b expected %b", index, ev_sat_rot, exp[284]));
        if (ev_sat_rot) sat_events++;
        checked++;
      end
    end
  end

  // STIMULUS
  initial begin
    string build;
    int    handle;
    int    gap;
    if (!$value$plusargs("BUILD=%s", build)) build = ".";
    handle = $fopen({build, "/lin_count.txt"}, "r");
    if (handle == 0) begin
      $display("RESULT: FAIL no stimulus in %s", build);
      $finish;
    end
    void'($fscanf(handle, "%d", count));
    $fclose(handle);
    if (count <= 0 || count > MaxVectors) begin
      $display("RESULT: FAIL bad vector count %0d", count);
      $finish;
    end
    $readmemh({build, "/lin_stim.hex"}, stim);
    $readmemh({build, "/lin_expect.hex"}, expected);
    void'($urandom(Seed));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int n = 0; n < count; n++) begin
      // A reset in flight drops every vector inside the unit.
      if (n == ResetAt) begin
        rst_n <= 1'b0;
        @(posedge clk);
        dropped += sent_index.size();
        sent_index.delete();
        sent_at.delete();
        rst_n <= 1'b1;
        @(posedge clk);
      end
      vec_valid <= 1'b1;
      {vec_rgrp, vec_yr, vec_ctx} <= stim[n];
      sent_at.push_back(cycle + 1);
      sent_index.push_back(n);
      @(posedge clk);
      vec_valid <= 1'b0;
      vec_ctx   <= `HL_CTX_W'({$urandom, $urandom});
      vec_yr    <= {6{$urandom}};
      gap = ($urandom % 8 == 0) ? 1 + $urandom % 5 : 1;
      repeat (gap) @(posedge clk);
    end
    repeat (MaxLatency + 4) @(posedge clk);

    if (sent_index.size() != 0) fail($sformatf("%0d vectors never left", sent_index.size()));
    if (latency != longint'(EstAt))
      fail($sformatf("latency %0d, est_valid_o is due %0d cycles after vec_valid_i", latency, EstAt));
    if (gl_full == 0) fail("no saturated linear gain seen");
    if (latency > longint'(MaxLatency))
      fail($sformatf("latency %0d above %0d", latency, MaxLatency));
    $display("FIGURE lin_latency_cycles %0d target %0d", latency, MaxLatency);
    $display("checked %0d vectors, %0d dropped by reset, %0d SAT_ROT events", checked, dropped,
             sat_events);
    $display("%0d saturated linear gains", gl_full);
    if (fail_count == 0 && checked + dropped == count) $display("RESULT: PASS");
    else
      $display("RESULT: FAIL %0d errors, %0d of %0d vectors checked", fail_count, checked, count);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(10 * 400000);
    $display("RESULT: FAIL watchdog");
    $finish;
  end

endmodule
