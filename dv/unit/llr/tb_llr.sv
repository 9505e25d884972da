`include "hl_defs.vh"

module tb_llr;

  localparam int Lanes = 5;  // K_MAX 4 to 16, then MAX_STREAMS 2 with K_MAX 4
  localparam int LinTarget = `HL_T_WR_LIN - `HL_T_EST;
  localparam int TreeTarget = `HL_T_WR_TREE - `HL_T_LIST;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  // ONE LANE PER K_MAX
  logic [Lanes-1:0] done;
  int errors[Lanes];
  int checked_lin[Lanes];
  int checked_tree[Lanes];
  int dropped[Lanes];
  int sat_events[Lanes];
  int model_checked[Lanes];
  int cm_checked[Lanes];
  int lin_latency[Lanes];
  int tree_latency[Lanes];

  genvar g;
  generate
    for (g = 0; g < 4; g++) begin : g_lane
      tb_llr_lane #(
          .KMax(4 * (g + 1)),
          .Seed(8821 + g)
      ) u_lane (
          .clk         (clk),
          .done        (done[g]),
          .errors      (errors[g]),
          .checked_lin (checked_lin[g]),
          .checked_tree(checked_tree[g]),
          .dropped     (dropped[g]),
          .sat_events  (sat_events[g]),
          .model_checked(model_checked[g]),
          .cm_checked  (cm_checked[g]),
          .lin_latency (lin_latency[g]),
          .tree_latency(tree_latency[g])
      );
    end
  endgenerate

  tb_llr_lane #(
      .KMax      (4),
      .MaxStreams(2),
      .Seed      (8825)
  ) u_small (
      .clk         (clk),
      .done        (done[4]),
      .errors      (errors[4]),
      .checked_lin (checked_lin[4]),
      .checked_tree(checked_tree[4]),
      .dropped     (dropped[4]),
      .sat_events  (sat_events[4]),
      .model_checked(model_checked[4]),
      .cm_checked  (cm_checked[4]),
      .lin_latency (lin_latency[4]),
      .tree_latency(tree_latency[4])
  );

  bind hl_llr hl_llr_checker u_llr_checker (.*);

  // SUMMARY
  initial begin
    int total_errors = 0;
    int total_lin = 0;
    int total_tree = 0;
    int total_model = 0;
    int total_cm = 0;
    bit latency_ok = 1'b1;
    #1;
    wait (&done);
    for (int l = 0; l < Lanes; l++) begin
      total_errors += errors[l];
      total_lin += checked_lin[l];
      total_tree += checked_tree[l];
      total_model += model_checked[l];
      total_cm += cm_checked[l];
      if (lin_latency[l] != LinTarget || tree_latency[l] != TreeTarget) latency_ok = 1'b0;
      $display("FIGURE llr_%s_vectors linear %0d tree %0d dropped_by_reset %0d sat_llr_events %0d",
               l < 4 ? $sformatf("k%0d", 4 * (l + 1)) : "s2k4", checked_lin[l], checked_tree[l], dropped[l], sat_events[l]);
    end
    $display("FIGURE llr_linear_latency_cycles %0d target %0d", lin_latency[3], LinTarget);
    $display("FIGURE llr_tree_latency_cycles %0d target %0d", tree_latency[3], TreeTarget);
    $display("FIGURE llr_vectors_checked linear %0d tree %0d", total_lin, total_tree);
    $display("FIGURE llr_words_matched_by_model %0d", total_model);
    $display("FIGURE llr_corrected_metric_lists_checked %0d", total_cm);
    if (total_errors == 0 && latency_ok && total_lin > 0 && total_tree > 0 && total_model > 0 &&
        total_cm > 0)
      $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d errors, latency %s", total_errors, latency_ok ? "as specified" : "wrong");
    $finish;
  end

  // WATCHDOG
  initial begin
    #(10 * 2000000);
    $display("RESULT: FAIL watchdog");
    $finish;
  end

endmodule
