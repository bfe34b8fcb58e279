// ----------------------------------------------------------------------------
// tb_demod.sv : PDCCH demodulator top-level testbench
// ----------------------------------------------------------------------------

module tb_demod;

  import hfs_demod_tb_pkg::*;
  import hfs_demod_tb_outcome_pkg::*;
  import hfs_demod_tb_corner_pkg::*;

  // ==========================================================================
  // Clock, ports and DUT
  // ==========================================================================

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  tb_demod_if ports (.clk(clk));

  hfs_demod_top u_dut (
      .clk          (clk),
      .rst_n        (ports.rst_n),
      .paddr        (ports.paddr),
      .psel         (ports.psel),
      .penable      (ports.penable),
      .pwrite       (ports.pwrite),
      .pwdata       (ports.pwdata),
      .pstrb        (ports.pstrb),
      .pprot        (ports.pprot),
      .prdata       (ports.prdata),
      .pready       (ports.pready),
      .pslverr      (ports.pslverr),
      .s_axis_tdata (ports.s_axis_tdata),
      .s_axis_tvalid(ports.s_axis_tvalid),
      .s_axis_tready(ports.s_axis_tready),
      .s_axis_tlast (ports.s_axis_tlast),
      .m_axis_tdata (ports.m_axis_tdata),
      .m_axis_tvalid(ports.m_axis_tvalid),
      .m_axis_tready(ports.m_axis_tready),
      .m_axis_tlast (ports.m_axis_tlast),
      .irq          (ports.irq)
  );

  // No port shows IRQ_STATUS and IRQ_ENABLE in every cycle, so the monitor
  // reads them by a read-only backdoor.
  assign ports.irq_status = u_dut.u_regs.irq_status_q;
  assign ports.irq_enable = u_dut.u_regs.irq_enable_q;

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  tb_env env;

  // Cycle budget of each test; a hang fails the test here and nowhere else
  function automatic longint unsigned test_budget(string name);
    case (name)
      "random":          return 6_000_000;
      "corner_mappings": return 3_000_000;
      "shift":           return 3_000_000;
      "soak":            return 1_200_000;
      default:           return 2_000_000;
    endcase
  endfunction

  always @(posedge clk) begin
    hfs_demod_tb_pkg::now <= ports.cycle;
    if (env != null && ports.cycle >= env.deadline) begin
      check(1'b0, $sformatf(
            "watchdog: test %s ran %0d cycles while waiting for %s",
            env.test_name,
            env.deadline,
            env.waiting_for
            ));
      close_test();
      $finish;
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  string           test = "single";
  int              seed = 1;
  longint unsigned budget;
  tb_corner        tests;

  initial begin
    if (!$value$plusargs("TEST=%s", test)) void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    hfs_demod_tb_pkg::verbose = $test$plusargs("verbose");
    budget = test_budget(test);
    void'($value$plusargs("max_cycles=%d", budget));
    $display("tb_demod: test %s, seed %0d, watchdog %0d cycles", test, seed, budget);

    env = new(ports, seed);
    env.test_name = test;
    env.deadline = budget;
    tests = new(env);
    env.start_threads();
    env.initial_reset();
    tests.run(test);
    tests.finish();
    close_test();
    $finish;
  end

endmodule
