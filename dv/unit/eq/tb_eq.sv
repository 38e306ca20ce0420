// Unit testbench of vb_eq: reciprocal sweep, one-branch and two-branch builds
module tb_eq;
  import vb_eq_pkg::*;

  localparam int RECIP_LAT = 5;
  localparam int MANTISSAS = 1 << 15;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  bit finished[2];
  int checked[2];

  always #1 i_clk = !i_clk;

  eq_harness #(
      .NB(1)
  ) u_one (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_finished(finished[0]),
      .o_checked (checked[0])
  );

  eq_harness #(
      .NB(2)
  ) u_two (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_finished(finished[1]),
      .o_checked (checked[1])
  );

  // Reciprocal over every normalized mantissa
  logic [MANTISSA_W-1:0] mantissa;
  logic [   RECIP_W-1:0] recip;
  int                    recip_expect[MANTISSAS];
  bit                    recip_done;

  vb_eq_recip u_recip (
      .i_clk     (i_clk),
      .i_mantissa(mantissa),
      .o_recip   (recip)
  );

  initial begin
    int fd;
    int out_fd;
    int code;
    recip_done = 0;
    mantissa = MANTISSA_W'(MANTISSAS);
    fd = $fopen("recip_expect.txt", "r");
    if (fd == 0) $fatal(1, "tb_eq: recip_expect.txt missing");
    for (int index = 0; index < MANTISSAS; index++) begin
      code = $fscanf(fd, "%d", recip_expect[index]);
      if (code != 1) $fatal(1, "tb_eq: short recip_expect.txt");
    end
    $fclose(fd);
    out_fd = $fopen("recip_out.txt", "w");
    for (int index = 0; index < MANTISSAS + RECIP_LAT; index++) begin
      mantissa <= MANTISSA_W'(MANTISSAS + (index % MANTISSAS));
      @(posedge i_clk);
      #0;
      if (index >= RECIP_LAT) begin
        if (int'(recip) != recip_expect[index-RECIP_LAT]) begin
          $fatal(1, "tb_eq: recip(%0d) = %0d, expected %0d", MANTISSAS + index - RECIP_LAT, recip,
                 recip_expect[index-RECIP_LAT]);
        end
        $fdisplay(out_fd, "%0d %0d", MANTISSAS + index - RECIP_LAT, recip);
      end
    end
    $fclose(out_fd);
    recip_done = 1;
  end

  // Reset, completion and watchdog
  initial begin
    int cycles;
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    cycles = 0;
    while (!(finished[0] && finished[1] && recip_done)) begin
      @(posedge i_clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) $fatal(1, "tb_eq: watchdog after %0d cycles", cycles);
    end
    $display("TEST PASSED: %0d reciprocals, %0d + %0d carriers checked", MANTISSAS, checked[0],
             checked[1]);
    $finish;
  end

endmodule
