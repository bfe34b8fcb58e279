// ----------------------------------------------------------------------------
// tb_top.sv : Heifer-SCL top-level testbench
// ----------------------------------------------------------------------------

module tb_top;

  import hfs_pkg::*;
  import hfs_tb_pkg::*;
  import hfs_tb_directed_pkg::*;
  import hfs_tb_corner_pkg::*;
  import hfs_tb_control_pkg::*;
  import hfs_tb_edge_pkg::*;
  import hfs_tb_columns_pkg::*;
  import hfs_tb_soak_pkg::*;

  parameter int L_MAX = 8;

  // ==========================================================================
  // Clock, ports and DUT
  // ==========================================================================

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  tb_top_if ports (.clk(clk));

  // A synthesized netlist has no parameters, so the gate-level build
  // instantiates it bare. PARAM.L_MAX still has to match L_MAX.
`ifdef HFS_GATE_LEVEL
  hfs_top u_dut (
`else
  hfs_top #(
      .L_MAX(L_MAX)
  ) u_dut (
`endif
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

  // ==========================================================================
  // Edge count for messages, and the absolute limit
  // ==========================================================================

  longint unsigned max_cycles = 4_000_000;

  always @(posedge clk) begin
    hfs_tb_pkg::now <= ports.cycle;
    if (ports.cycle >= max_cycles) begin
      check(1'b0, $sformatf("absolute limit of %0d cycles reached", max_cycles));
      close_test();
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  string      test = "regs";
  string      job_path = "";
  int         seed = 1;
  tb_env      env;
  tb_soak     tests;

  initial begin
    if (!$value$plusargs("TEST=%s", test)) void'($value$plusargs("test=%s", test));
    if (!$value$plusargs("JOB=%s", job_path)) void'($value$plusargs("job=%s", job_path));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    hfs_tb_pkg::verbose = $test$plusargs("verbose");
    $display("tb_top: test %s, seed %0d, L_MAX %0d%s", test, seed, L_MAX,
             job_path == "" ? "" : {", job ", job_path});

    env = new(ports, seed, L_MAX);
    void'($value$plusargs("cases=%s", env.cases_dir));
    void'($value$plusargs("sink_ready=%d", env.pin_ready));
    void'($value$plusargs("sink_holdoff=%d", env.pin_holdoff));
    void'($value$plusargs("source_gap=%d", env.pin_gap));
    tests = new(env);
    env.start_threads();
    env.initial_reset();
    env.read_param();
    tests.run(test, job_path);

    env.wait_cycles(20);
    check(env.reset_violations == 0, "no port active while in reset", 1'b1);
    check(env.sink.stability_errors == 0, "output stream held every beat until it was taken", 1'b1);
    close_test();
    $finish;
  end

endmodule
