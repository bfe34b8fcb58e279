// ----------------------------------------------------------------------------
// tb_gl_reset.sv : netlist reset from an unknown state
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_gl_reset;

  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 32;
  localparam int READ_WAIT_LIMIT = 16;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [31:0] BLOCK_ID = 32'h4846_5343;

  // ==========================================================================
  // Clock, ports and netlist
  // ==========================================================================

  logic        clk = 1'b0;
  logic        rst_n;

  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  wire  [31:0] prdata;
  wire         pready;
  wire         pslverr;

  logic [47:0] s_axis_tdata;
  logic        s_axis_tvalid;
  wire         s_axis_tready;
  logic        s_axis_tlast;

  wire  [63:0] m_axis_tdata;
  wire         m_axis_tvalid;
  logic        m_axis_tready;
  wire         m_axis_tlast;

  wire         irq;

  always #1.5 clk = ~clk;

  hfs_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .irq          (irq)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int passed = 0;
  int failed = 0;

  task automatic check(input logic condition, input string what);
    if (condition === 1'b1) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at %0t ps: %s", $time, what);
    end
  endtask

  task automatic check_known(input string phase);
    check(!$isunknown(s_axis_tready), {phase, ": s_axis_tready known"});
    check(!$isunknown(m_axis_tvalid), {phase, ": m_axis_tvalid known"});
    check(!$isunknown(m_axis_tlast), {phase, ": m_axis_tlast known"});
    check(!$isunknown(pready), {phase, ": pready known"});
    check(!$isunknown(pslverr), {phase, ": pslverr known"});
    check(!$isunknown(irq), {phase, ": irq known"});
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Every input changes on the falling edge and every output is sampled
  // there, because the netlist runs with zero delay. The handshake inputs are
  // idle and known, and the inputs that only count alongside them are left
  // unknown, so an X that leaks from them into the control outputs is seen.

  initial begin
    int waits;

    rst_n         = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'bx;
    paddr         = 'x;
    pwdata        = 'x;
    pstrb         = 'x;
    pprot         = 'x;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = 'x;
    s_axis_tlast  = 1'bx;
    m_axis_tready = 1'b1;

    // Reset
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check(pready === 1'b0, "in reset: pready low");
      check(s_axis_tready === 1'b0, "in reset: s_axis_tready low");
      check(m_axis_tvalid === 1'b0, "in reset: m_axis_tvalid low");
      check(irq === 1'b0, "in reset: irq low");
    end
    rst_n = 1'b1;

    // Idle after reset
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      check_known("idle after reset");
      check(s_axis_tready === 1'b1, "idle after reset: s_axis_tready high");
      check(m_axis_tvalid === 1'b0, "idle after reset: m_axis_tvalid low");
      check(irq === 1'b0, "idle after reset: irq low");
    end

    // ID read
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = REG_ID;
    pstrb  = 4'h0;
    pprot  = 3'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    @(negedge clk);
    while (pready !== 1'b1 && waits < READ_WAIT_LIMIT) begin
      check_known("ID read");
      waits++;
      @(negedge clk);
    end
    check(pready === 1'b1, "ID read: pready within the wait limit");
    check_known("ID read");
    check(pslverr === 1'b0, "ID read: pslverr low");
    check(prdata === BLOCK_ID, $sformatf("ID read: prdata %h is %h", prdata, BLOCK_ID));
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'bx;
    paddr   = 'x;
    pstrb   = 'x;
    pprot   = 'x;

    repeat (4) begin
      @(negedge clk);
      check_known("idle after the read");
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
