// The runner starts a simulator for every unit test, so this one only relays the verdict that
// the pre step wrote after its Yosys runs.
module tb_rx_divider;

  string dir;
  string line;
  int    fd;
  bit    passed;

  initial begin
    if (!$value$plusargs("BUILD=%s", dir)) dir = ".";
    fd = $fopen({dir, "/rx_divider.txt"}, "r");
    if (fd == 0) begin
      $display("RESULT: FAIL no report of the divider check in the run folder");
      $finish;
    end
    while ($fgets(line, fd)) begin
      if (line == "VERDICT PASS\n") passed = 1;
      else $write("%s", line);
    end
    $fclose(fd);
    if (passed) $display("RESULT: PASS");
    else $display("RESULT: FAIL the divider check gave no passing verdict");
    $finish;
  end

endmodule
