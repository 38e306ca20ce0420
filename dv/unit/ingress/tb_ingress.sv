// vb_ingress testbench against the bit-exact NumPy model
module tb_ingress;
  import vb_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int DRAIN_CYCLES = 64;
  localparam int MID_RESET_SCENARIO = 2;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic i_valid;
  cplx12_t i_sample;
  logic signed [PHASE_W-1:0] i_cfo;
  logic signed [SFO_W-1:0] i_sfo;
  logic o_valid;
  cplx12_t o_sample;

  always #1 i_clk = ~i_clk;

  vb_ingress #(
      .SFO_W(SFO_W)
  ) dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_sample(i_sample),
      .i_cfo   (i_cfo),
      .i_sfo   (i_sfo),
      .o_valid (o_valid),
      .o_sample(o_sample)
  );

  // Scoreboard of expected samples
  class ingress_scoreboard;
    cplx12_t expected[$];
    int checked;
    int errors;
    int result_file;

    function new(int result_file);
      this.result_file = result_file;
    endfunction

    function void push(cplx12_t sample);
      expected.push_back(sample);
    endfunction

    function void check(cplx12_t actual, int scenario);
      cplx12_t want;
      $fdisplay(result_file, "%0d %0d %0d", scenario, int'(actual.re), int'(actual.im));
      if (expected.size() == 0) begin
        $fatal(1, "scenario %0d: unexpected output %0d %0d", scenario, int'(actual.re),
               int'(actual.im));
      end
      want = expected.pop_front();
      if (actual != want) begin
        errors++;
        $fatal(1, "scenario %0d output %0d: got %0d %0d, model %0d %0d", scenario, checked,
               int'(actual.re), int'(actual.im), int'(want.re), int'(want.im));
      end
      checked++;
    endfunction
  endclass

  ingress_scoreboard scoreboard;
  int scenario;
  longint cycle;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired");
    end
    if (i_rst_n && o_valid) begin
      scoreboard.check(o_sample, scenario);
    end
  end

  initial begin
    string outdir;
    int stim;
    int expected_file;
    int result_file;
    int scenarios;
    int inputs;
    int outputs;
    int gap;
    int re;
    int im;
    int cfo;
    int sfo;
    int total;
    int checked_before;

    cycle = 0;
    i_rst_n = 1'b0;
    i_valid = 1'b0;
    i_sample = '0;
    i_cfo = '0;
    i_sfo = '0;
    total = 0;
    if (!$value$plusargs("out=%s", outdir)) begin
      outdir = ".";
    end
    stim = $fopen({outdir, "/ingress_stim.txt"}, "r");
    expected_file = $fopen({outdir, "/ingress_expected.txt"}, "r");
    result_file = $fopen({outdir, "/ingress_out.txt"}, "w");
    if (stim == 0 || expected_file == 0 || result_file == 0) begin
      $fatal(1, "cannot open vector files in %s", outdir);
    end
    scoreboard = new(result_file);
    void'($fscanf(stim, "%d", scenarios));

    for (scenario = 0; scenario < scenarios; scenario++) begin
      if ($fscanf(stim, "%d %d %d %d", inputs, outputs, cfo, sfo) != 4) begin
        $fatal(1, "bad scenario header %0d", scenario);
      end
      for (int index = 0; index < outputs; index++) begin
        cplx12_t sample;
        if ($fscanf(expected_file, "%d %d", re, im) != 2) begin
          $fatal(1, "short expected file");
        end
        sample.re = SAMPLE_W'(re);
        sample.im = SAMPLE_W'(im);
        scoreboard.push(sample);
      end

      // Reset in front of every scenario, the first input in the first cycle after it
      i_rst_n <= 1'b0;
      repeat (3) @(posedge i_clk);
      i_cfo   <= PHASE_W'(cfo);
      i_sfo   <= SFO_W'(sfo);
      i_rst_n <= 1'b1;
      checked_before = scoreboard.checked;

      for (int index = 0; index < inputs; index++) begin
        if ($fscanf(stim, "%d %d %d", gap, re, im) != 3) begin
          $fatal(1, "short stimulus file");
        end

        // One scenario is cut by a reset in mid-traffic, its outputs so far must match
        if (scenario == MID_RESET_SCENARIO && index >= inputs / 2) begin
          if (index == inputs / 2) begin
            i_rst_n <= 1'b0;
          end
          continue;
        end
        i_valid <= 1'b1;
        i_sample.re <= SAMPLE_W'(re);
        i_sample.im <= SAMPLE_W'(im);
        @(posedge i_clk);
        i_valid  <= 1'b0;
        i_sample <= 'x;
        repeat (gap) @(posedge i_clk);
      end
      if (scenario == MID_RESET_SCENARIO) begin
        @(posedge i_clk);
        if (scoreboard.checked - checked_before < outputs / 4) begin
          $fatal(1, "scenario %0d: only %0d outputs before the reset", scenario,
                 scoreboard.checked - checked_before);
        end
        outputs = scoreboard.checked - checked_before;
        scoreboard.expected.delete();
        $display("scenario %0d: reset after %0d inputs, %0d outputs matched the model up to it",
                 scenario, inputs / 2, outputs);
        total += outputs;
        continue;
      end
      repeat (DRAIN_CYCLES) @(posedge i_clk);
      if (scoreboard.expected.size() != 0) begin
        $fatal(1, "scenario %0d: %0d model outputs never appeared", scenario,
               scoreboard.expected.size());
      end
      total += outputs;
      $display("scenario %0d: %0d inputs, %0d outputs match the model", scenario, inputs, outputs);
    end

    $fclose(result_file);
    if (scoreboard.errors != 0 || scoreboard.checked != total) begin
      $fatal(1, "checked %0d of %0d outputs", scoreboard.checked, total);
    end
    $display("TEST PASSED: %0d outputs bit-exact in %0d scenarios", total, scenarios);
    $finish;
  end

endmodule
