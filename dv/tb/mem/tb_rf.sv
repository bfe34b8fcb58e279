// ----------------------------------------------------------------------------
// tb_rf.sv : memory wrappers against a reference array
// ----------------------------------------------------------------------------

module tb_rf #(
    parameter int unsigned WIDTH = 100,
    parameter int unsigned DEPTH = 20
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned MAX_REPORTS = 10;

  // Random data is drawn 32 bits at a time, four words at most.
  if (WIDTH > 128) begin : g_width_check
    $fatal(1, "tb_rf: WIDTH %0d above 128", WIDTH);
  end

  // ---------------------------------------------------------------------------
  // Clock and devices under test
  // ---------------------------------------------------------------------------
  logic                  clk;
  logic                  we;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [     WIDTH-1:0] wdata;
  logic                  re;
  logic [ADDR_WIDTH-1:0] raddr;
  logic [     WIDTH-1:0] rdata_macro;
  logic [     WIDTH-1:0] rdata_flops;
  logic [     WIDTH-1:0] rdata_comb;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hfs_rf_1r1w #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .USE_MACRO(1'b1)
  ) u_macro (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata_macro)
  );

  hfs_rf_1r1w #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .USE_MACRO(1'b0)
  ) u_flops (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata_flops)
  );

  hfs_flop_array #(
      .WIDTH          (WIDTH),
      .DEPTH          (DEPTH),
      .REGISTERED_READ(1'b0)
  ) u_comb (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata_comb)
  );

  // ---------------------------------------------------------------------------
  // Reference and checks
  // ---------------------------------------------------------------------------
  logic        [WIDTH-1:0] reference         [DEPTH];
  bit                      written           [DEPTH];

  bit                      pending_read;
  bit                      pending_known;
  logic        [WIDTH-1:0] pending_data;

  int unsigned             errors;
  int unsigned             registered_checks;
  int unsigned             comb_checks;
  int unsigned             collision_checks;

  function automatic void report(string source, logic [WIDTH-1:0] actual,
                                 logic [WIDTH-1:0] expected);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR %0t %s: read %h, expected %h", $time, source, actual, expected);
    end
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  // Phase weights, percent
  int unsigned write_percent;
  int unsigned read_percent;
  int unsigned collision_percent;

  task automatic drive_cycle();
    @(negedge clk);

    // Registered reads issued last cycle
    if (pending_read && pending_known) begin
      registered_checks++;
      if (rdata_macro !== pending_data) report("macro", rdata_macro, pending_data);
      if (rdata_flops !== pending_data) report("flops", rdata_flops, pending_data);
    end

    // New request
    we    = ($urandom_range(99) < write_percent);
    re    = ($urandom_range(99) < read_percent);
    waddr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
    wdata = random_word();
    if ($urandom_range(99) < collision_percent) raddr = waddr;
    else raddr = ADDR_WIDTH'($urandom_range(DEPTH - 1));

    // A read of the row being written must see the old data.
    pending_read  = re;
    pending_known = written[raddr];
    pending_data  = reference[raddr];
    if (re && we && raddr == waddr && written[raddr] && wdata != reference[raddr]) begin
      collision_checks++;
    end

    // Combinational read before the write lands
    #1;
    if (written[raddr]) begin
      comb_checks++;
      if (rdata_comb !== reference[raddr]) report("comb", rdata_comb, reference[raddr]);
    end

    if (we) begin
      reference[waddr] = wdata;
      written[waddr]   = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    string       test;
    int unsigned seed;

    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_rf: test %s, seed %0d, WIDTH %0d, DEPTH %0d", test, seed, WIDTH, DEPTH);

    if (test != "random") begin
      $display("TEST FAILED: unknown test %s", test);
      $fatal(1);
    end

    we                = 1'b0;
    re                = 1'b0;
    waddr             = '0;
    raddr             = '0;
    wdata             = '0;

    // Fill, reading behind the writes
    write_percent     = 100;
    read_percent      = 50;
    collision_percent = 0;
    for (int unsigned cycle = 0; cycle < 4 * DEPTH; cycle++) drive_cycle();

    // Read-during-write of one row
    write_percent     = 100;
    read_percent      = 100;
    collision_percent = 100;
    for (int unsigned cycle = 0; cycle < 4 * DEPTH; cycle++) drive_cycle();

    // Random traffic
    write_percent     = 50;
    read_percent      = 60;
    collision_percent = 20;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) drive_cycle();

    // Idle, then back-to-back reads
    write_percent = 0;
    read_percent  = 0;
    for (int unsigned cycle = 0; cycle < 8; cycle++) drive_cycle();
    read_percent = 100;
    for (int unsigned cycle = 0; cycle < 4 * DEPTH; cycle++) drive_cycle();
    read_percent = 0;
    drive_cycle();

    $display("tb_rf: %0d registered, %0d combinational, %0d read-during-write checks",
             registered_checks, comb_checks, collision_checks);
    // Minimum check counts
    if (registered_checks < CYCLES / 4 || comb_checks < CYCLES / 2
        || collision_checks < DEPTH) begin
      $display("TEST FAILED: too few checks");
      $fatal(1);
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
