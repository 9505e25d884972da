`include "hl_defs.vh"

module tb_llr;

  localparam int Seed = 8821;
  localparam int MaxVectors = 20000;
  localparam int MaxLatency = 10;
  localparam int StimW = `HL_PERM_W + `HL_EST_GL_W + `HL_EST_U_W + `HL_CTX_W;
  localparam int ExpW = `HL_LLR_DATA_W + 1;
  localparam int ResetAt = 7000;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                      est_valid = 1'b0;
  logic [     `HL_CTX_W-1:0] est_ctx = '0;
  logic [   `HL_EST_U_W-1:0] est_u = '0;
  logic [  `HL_EST_GL_W-1:0] est_gl = '0;
  logic [    `HL_PERM_W-1:0] est_perm = '0;
  wire                       llr_valid;
  wire  [     `HL_CTX_W-1:0] llr_ctx;
  wire  [`HL_LLR_DATA_W-1:0] llr_data;
  wire                       ev_sat_llr;

  hl_llr u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .est_valid_i (est_valid),
      .est_ctx_i   (est_ctx),
      .est_u_i     (est_u),
      .est_gl_i    (est_gl),
      .est_perm_i  (est_perm),
      .llr_valid_o (llr_valid),
      .llr_ctx_o   (llr_ctx),
      .llr_data_o  (llr_data),
      .ev_sat_llr_o(ev_sat_llr)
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

  task automatic fail(string msg);
    fail_count++;
    if (fail_count <= 20) $display("ERROR cycle %0d %s", cycle, msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // OUTPUT CHECK
  always @(posedge clk) begin
    if (rst_n && ev_sat_llr && !llr_valid) fail("ev_sat_llr_o without llr_valid_o");
    if (rst_n && llr_valid) begin
      if (sent_index.size() == 0) begin
        fail("llr_valid_o without a vector in flight");
      end else begin
        automatic int index = sent_index.pop_front();
        automatic longint start = sent_at.pop_front();
        automatic logic [ExpW-1:0] exp = expected[index];
        automatic logic [StimW-1:0] in = stim[index];
        if (latency < 0) latency = cycle - start;
        if (cycle - start != latency)
          fail($sformatf("vector %0d latency %0d, first was %0d", index, cycle - start, latency));
        if (llr_ctx !== in[`HL_CTX_W-1:0]) fail($sformatf("vector %0d ctx %h", index, llr_ctx));
        for (int l = 0; l < `HL_LLR_LANES; l++) begin
          if (llr_data[8*l+:8] !== exp[8*l+:8]) begin
            fail($sformatf(
                 "vector %0d lane %0d llr %0d expected %0d",
                 index,
                 l,
                 $signed(
                     llr_data[8*l+:8]
                 ),
                 $signed(
                     exp[8*l+:8]
                 )
                 ));
          end
        end
        if (ev_sat_llr !== exp[ExpW-1])
          fail($sformatf("vector %0d ev_sat_llr_o %b expected %b", index, ev_sat_llr, exp[ExpW-1]));
        if (ev_sat_llr) sat_events++;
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
    handle = $fopen({build, "/llr_count.txt"}, "r");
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
    $readmemh({build, "/llr_stim.hex"}, stim);
    $readmemh({build, "/llr_expect.hex"}, expected);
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
      est_valid <= 1'b1;
      {est_perm, est_gl, est_u, est_ctx} <= stim[n];
      sent_at.push_back(cycle + 1);
      sent_index.push_back(n);
      @(posedge clk);
      est_valid <= 1'b0;
      est_u     <= `HL_EST_U_W'({5{$urandom}});
      est_gl    <= {3{$urandom}};
      gap = ($urandom % 8 == 0) ? 1 + $urandom % 5 : 1;
      repeat (gap) @(posedge clk);
    end
    repeat (MaxLatency + 4) @(posedge clk);

    if (sent_index.size() != 0) fail($sformatf("%0d vectors never left", sent_index.size()));
    if (latency > longint'(MaxLatency))
      fail($sformatf("latency %0d above %0d", latency, MaxLatency));
    $display("FIGURE llr_latency_cycles %0d target %0d", latency, MaxLatency);
    $display("checked %0d vectors, %0d dropped by reset, %0d SAT_LLR events", checked, dropped,
             sat_events);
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
