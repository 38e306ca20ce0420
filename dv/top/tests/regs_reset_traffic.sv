// Reset in the middle of an APB access and of input traffic

class regs_reset_traffic_test extends vb_test;
  function new(vb_env env);
    super.new(env);
    cycle_limit = 600_000;
  endfunction

  // Starts an APB write and asserts reset in its setup phase (offset 0), its
  // access phase (1) or the cycle after it (2)
  task reset_during_write(int offset, int length);
    vb_apb_result_t result;
    fork
      env.apb.access(1'b1, REG_TAP_THRESH, $urandom(), 4'hF, result);
      begin
        repeat (offset) @(posedge env.vif.clk);
        env.vif.rst_n <= 1'b0;
      end
    join
    if (offset < 2 && !result.aborted) $fatal(1, "write completed although reset cut it");

    // The master is not reset with the block, so it keeps an access phase
    // open through the reset, which must get no pready
    env.vif.psel <= 1'b1;
    env.vif.penable <= 1'b1;
    repeat (length) @(posedge env.vif.clk);
    env.apb.release_bus();
  endtask

  virtual task body();
    logic [31:0] sign_word;
    logic [31:0] first_word;
    int kind;

    cold_start();
    sign_word = $urandom();
    env.write(TBL_SIGN_BASE + 16'd20, sign_word);

    env.ddc.source = SRC_GUARD;
    env.ddc.guard_fft = 2048;
    env.ddc.guard_len = 512;

    for (int round = 0; round < 9; round++) begin
      // Registers away from reset values, traffic running
      env.write(REG_IRQ_ENABLE, 32'h7);
      env.write(REG_SCALE, 32'h15);
      env.write(REG_LOCK_CTRL, $urandom());
      env.ddc.set_rate(1, $urandom_range(5, 12));
      env.ddc.on = 1'b1;
      if (round % 2 == 1) enable(forced(MODE_2K, GUARD_1_4));
      env.cycles($urandom_range(200, 30_000));

      // Reset cuts the access, then an access in the first cycle after it
      reset_during_write(round / 3, $urandom_range(1, 16));
      kind = round % 3;
      env.vif.rst_n <= 1'b1;
      case (kind)
        0: env.expect_reg(REG_ID, ID_VALUE, "ID in the first cycle after reset");
        1: begin
          env.write(REG_IRQ_ENABLE, 32'h5);
          env.expect_reg(REG_IRQ_ENABLE, 32'h5,
                         "IRQ_ENABLE written in the first cycle after reset");
          env.write(REG_IRQ_ENABLE, 32'h0);
        end
        default: begin
          first_word = $urandom();
          env.write(TBL_SIGN_BASE + 16'd24, first_word);
          env.expect_reg(TBL_SIGN_BASE + 16'd24, first_word,
                         "sign word written in the first cycle after reset");
        end
      endcase
      env.check_reset_values($sformatf("round %0d after reset in traffic", round));
      env.expect_reg(TBL_SIGN_BASE + 16'd20, sign_word, "sign word across reset");
    end

    env.ddc.on = 1'b0;
    env.cycles(100);
    env.finish();
  endtask
endclass
