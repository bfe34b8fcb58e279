// ----------------------------------------------------------------------------
// hfs_code_pi_table.sv : interleaver pattern build and lookup copies
// ----------------------------------------------------------------------------

module hfs_code_pi_table
  import hfs_pkg::*;
  import hfs_polar_tables_pkg::PI_MAX;
(
    input logic clk,
    input logic rst_n,

    // Build control
    input  logic           start,
    input  logic [K_W-1:0] k_len,
    output logic           built,

    // Parity flag of every information index of the build copy
    output logic [K_MAX-1:0] parity,

    // Read copy
    input  logic            transfer,
    input  logic [ K_W-1:0] info_index,
    output logic [PI_W-1:0] pi
);

  // Table entries at or above 164 - 24 land on parity bits for every K.
  localparam int PARITY_BASE = K_MAX - CRC_W;

  // ==========================================================================
  // Runs of the table
  // ==========================================================================
  // The table splits into a few increasing runs. The entries not below 164-K
  // are therefore a suffix of every run, and pattern index k of run r is
  // table entry k + (entries dropped up to the end of run r).

  function automatic int run_count();
    int count;
    count = 1;
    for (int j = 1; j < K_MAX; j++) begin
      if (PI_MAX[j] < PI_MAX[j-1]) count++;
    end
    return count;
  endfunction

  localparam int RUNS = run_count();

  typedef logic [RUNS-1:0][K_W-1:0] run_table_t;

  // Table index of the last entry of every run
  function automatic run_table_t run_last();
    run_table_t last;
    int run;
    last = '0;
    run  = 0;
    for (int j = 0; j < K_MAX; j++) begin
      if (j == K_MAX - 1 || PI_MAX[j+1] < PI_MAX[j]) begin
        last[run] = K_W'(j);
        run++;
      end
    end
    return last;
  endfunction

  // Parity entries close every run, because they are the largest values.
  function automatic run_table_t run_tail();
    run_table_t tail;
    int run;
    tail = '0;
    run  = 0;
    for (int j = 0; j < K_MAX; j++) begin
      if (int'(PI_MAX[j]) >= PARITY_BASE) tail[run] = tail[run] + K_W'(1);
      if (j < K_MAX - 1 && PI_MAX[j+1] < PI_MAX[j]) run++;
    end
    return tail;
  endfunction

  localparam run_table_t RUN_LAST = run_last();
  localparam run_table_t RUN_TAIL = run_tail();

  function automatic int run_first(int run);
    return (run == 0) ? 0 : int'(RUN_LAST[run-1]) + 1;
  endfunction

  // Low index bits that cover one run
  function automatic logic [K_W-1:0] run_mask(int run);
    return K_W'((1 << $clog2(int'(RUN_LAST[run]) + 2 - run_first(run))) - 1);
  endfunction

  // ==========================================================================
  // Build sequence
  // ==========================================================================
  // built rises 16 cycles after start although the registers settle in
  // three. The constructor's hand-over timing for small codes depends on it.

  localparam int BUILD_CYCLES = 15;
  localparam int STEP_W = $clog2(BUILD_CYCLES + 1);

  logic [STEP_W-1:0] countdown;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      countdown <= '0;
      built     <= 1'b0;
    end else if (start) begin
      countdown <= STEP_W'(BUILD_CYCLES);
      built     <= 1'b0;
    end else if (countdown != '0) begin
      countdown <= countdown - STEP_W'(1);
      built     <= (countdown == STEP_W'(1));
    end
  end

  // ==========================================================================
  // Build copy
  // ==========================================================================

  logic       [PI_W-1:0] offset;
  run_table_t            dropped;
  run_table_t            dropped_next;
  run_table_t            run_end;

  // The offset is registered once k_len has settled, a cycle after start.
  always_ff @(posedge clk) begin
    if (countdown == STEP_W'(BUILD_CYCLES)) begin
      offset <= PI_W'(K_MAX) - k_len;
    end
  end

  // Entries below the offset form a prefix of every run.
  always_comb begin
    logic [K_W-1:0] total;
    logic [K_W-1:0] below;
    logic           low;
    logic           next_low;
    total = '0;
    for (int run = 0; run < RUNS; run++) begin
      below = '0;
      for (int j = run_first(run); j <= int'(RUN_LAST[run]); j++) begin
        low      = PI_MAX[j] < offset;
        next_low = (j < int'(RUN_LAST[run])) && (PI_MAX[j+1] < offset);
        if (low && !next_low) below = below | K_W'(j + 1 - run_first(run));
      end
      total = total + below;
      dropped_next[run] = total;
    end
  end

  always_ff @(posedge clk) begin
    if (countdown == STEP_W'(BUILD_CYCLES - 1)) begin
      dropped <= dropped_next;
    end
  end

  always_comb begin
    for (int run = 0; run < RUNS; run++) begin
      run_end[run] = RUN_LAST[run] + K_W'(1) - dropped[run];
    end
  end

  // Index p is parity when it lies in the tail of its run. The upper bound of
  // the last run is K, and flags at or above K are never read.
  always_ff @(posedge clk) begin
    if (countdown == STEP_W'(BUILD_CYCLES - 2)) begin
      for (int p = 0; p < K_MAX; p++) begin
        parity[p] <= 1'b0;
        for (int run = 0; run < RUNS; run++) begin
          if ((run == RUNS - 1 || K_W'(p) < run_end[run]) &&
              (p + int'(RUN_TAIL[run]) >= int'(run_end[run]))) begin
            parity[p] <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Read copy
  // ==========================================================================

  logic       [PI_W-1:0] read_offset;
  run_table_t            read_shift;
  run_table_t            read_end;

  // Pattern index k of run r sits at k + dropped - first within the run.
  always_ff @(posedge clk) begin
    if (transfer) begin
      read_offset <= offset;
      read_end    <= run_end;
      for (int run = 0; run < RUNS; run++) begin
        read_shift[run] <= dropped[run] - K_W'(run_first(run));
      end
    end
  end

  // Every run is read in parallel, to keep the adder ahead of the table
  // short, and the run of the index selects one. An index at or above K is
  // outside the lookup contract.
  always_comb begin
    logic [ K_W-1:0] position;
    logic [PI_W-1:0] value;
    logic [PI_W-1:0] selected;
    logic            in_run;
    int              previous;
    selected = '0;
    for (int run = 0; run < RUNS; run++) begin
      position = (info_index + read_shift[run]) & run_mask(run);
      value    = '0;
      for (int j = run_first(run); j <= int'(RUN_LAST[run]); j++) begin
        if (position == K_W'(j - run_first(run))) value = PI_MAX[j];
      end
      previous = (run == 0) ? 0 : run - 1;
      in_run   = (run == 0 || info_index >= read_end[previous]) &&
          (run == RUNS - 1 || info_index < read_end[run]);
      if (in_run) selected = selected | value;
    end
    pi = selected - read_offset;
  end

endmodule
