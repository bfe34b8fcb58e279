// ----------------------------------------------------------------------------
// hfs_demod_combiner_checker.sv : ring reads, REG pipeline and store writes
// ----------------------------------------------------------------------------

module hfs_demod_combiner_checker
  import hfs_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic cancel,

    // Configuration
    input logic [ RB_W-1:0] n_rb,
    input logic [REG_W-1:0] n_reg,
    input logic [      4:0] reg_beats,

    // Ring
    input logic                  read,
    input logic [RING_PTR_W-1:0] read_beat,
    input logic [RING_PTR_W-1:0] written,
    input logic [RING_PTR_W-1:0] released,

    // Row issue
    input logic                 issue,
    input logic [     RB_W-1:0] rb,
    input logic [          1:0] row,
    input logic [ANTENNA_W-1:0] antenna,
    input logic [          2:0] entry_centre,
    input logic                 issue_lowest,
    input logic                 issue_highest,
    input logic [     RB_W-1:0] estimated,
    input logic                 rb_release,

    // Smoothed pilot writes
    input logic                 pilot_write,
    input logic                 pilot_part,
    input logic [ANTENNA_W-1:0] pilot_antenna,
    input logic [          2:0] pilot_entry,

    // REG pipeline
    input logic       normalize_early,
    input logic       sum_done,
    input logic       sum_reg_last,
    input logic [1:0] sum_row,
    input logic       convert,
    input logic [1:0] convert_row,

    // Store
    input logic                         store_write,
    input logic       [STORE_ROW_W-1:0] store_row,
    input store_row_t                   store_data,
    input logic                         stored
);

  // ==========================================================================
  // Load records
  // ==========================================================================

  logic [STORE_ROWS-1:0] row_written;
  logic [STORE_ROW_W-1:0] rows_stored;
  logic [RB_W-1:0] rbs_released;
  logic stored_seen;
  logic [RING_PTR_W-1:0] unread;
  logic [RING_PTR_W-1:0] read_end;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      row_written  <= '0;
      rows_stored  <= '0;
      rbs_released <= '0;
      stored_seen  <= 1'b0;
    end else begin
      if (store_write) begin
        row_written[store_row] <= 1'b1;
        rows_stored            <= rows_stored + 1'b1;
      end
      if (rb_release) begin
        rbs_released <= rbs_released + 1'b1;
      end
      if (stored) begin
        stored_seen <= 1'b1;
      end
    end
  end

  // Every antenna's pilots are written in increasing order, in-phase part
  // first, so the checker knows which pilot each entry part holds.
  localparam int PILOT_INDEX_W = RB_W + 2;

  logic [PILOT_INDEX_W-1:0] parts_written[2][MAX_ANTENNAS];
  logic [PILOT_INDEX_W-1:0] entry_pilot  [2][MAX_ANTENNAS] [8];
  logic [PILOT_INDEX_W-1:0] centre_pilot;
  logic                     entries_hold;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      for (int part = 0; part < 2; part++) begin
        for (int index = 0; index < MAX_ANTENNAS; index++) begin
          parts_written[part][index] <= '0;
        end
      end
    end else if (pilot_write) begin
      parts_written[pilot_part][pilot_antenna] <= parts_written[pilot_part][pilot_antenna] + 1'b1;
      entry_pilot[pilot_part][pilot_antenna][pilot_entry] <=
          parts_written[pilot_part][pilot_antenna];
    end
  end

  assign centre_pilot = PILOT_INDEX_W'(3) * PILOT_INDEX_W'(rb) + PILOT_INDEX_W'(row);

  always_comb begin
    entries_hold = 1'b1;
    for (int part = 0; part < 2; part++) begin
      entries_hold = entries_hold && entry_pilot[part][antenna][entry_centre] == centre_pilot
          && parts_written[part][antenna] > centre_pilot;
      if (!issue_lowest) begin
        entries_hold = entries_hold
            && entry_pilot[part][antenna][entry_centre-1'b1] == centre_pilot - 1'b1;
      end
      if (!issue_highest) begin
        entries_hold = entries_hold
            && entry_pilot[part][antenna][entry_centre+1'b1] == centre_pilot + 1'b1
            && parts_written[part][antenna] > centre_pilot + 1'b1;
      end
    end
  end

  assign unread   = written - released;
  assign read_end = read_beat + RING_PTR_W'(2) - released;

  // ==========================================================================
  // Ring
  // ==========================================================================

  a_released_behind_written :
  assert property (@(posedge clk) disable iff (!rst_n) unread <= RING_PTR_W'(RING_BEATS));

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> read_end <= unread);

  a_read_even :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> !read_beat[0]);

  // A start, a cancel or a reset clears the count in the next cycle. The
  // disable covers only the reset cycle itself, so the cycle after a one-cycle
  // reset is excluded through the registered reset.
  logic [RING_PTR_W-1:0] released_before;
  logic                  counting_before;

  always_ff @(posedge clk) begin
    released_before <= released;
    counting_before <= rst_n && !start && !cancel;
  end

  a_release_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      counting_before && released != released_before
      |-> released == released_before + RING_PTR_W'(reg_beats));

  // ==========================================================================
  // Row issue
  // ==========================================================================

  a_issue_estimated :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> estimated > rb && rb < n_rb);

  // No pilot of a later RB has overwritten one that a row still reads
  a_row_pilots_present :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> entries_hold);

  a_release_after_estimate :
  assert property (@(posedge clk) disable iff (!rst_n) rbs_released <= estimated);

  // ==========================================================================
  // REG pipeline
  // ==========================================================================

  // The next REG refills a hold row only after its conversion read it
  a_hold_row_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_done && convert |-> convert_row >= sum_row);

  // The shared normalizers take the second half of a row alone
  a_normalizers_free :
  assert property (@(posedge clk) disable iff (!rst_n) sum_done |-> !normalize_early);

  a_conversion_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_done && sum_reg_last |-> !convert || convert_row == 2'd2);

  a_convert_rows :
  assert property (@(posedge clk) disable iff (!rst_n) convert |-> convert_row <= 2'd2);

  // ==========================================================================
  // Store
  // ==========================================================================

  a_store_row_inside :
  assert property (@(posedge clk) disable iff (!rst_n) store_write |-> store_row < n_reg);

  a_store_row_once :
  assert property (@(posedge clk) disable iff (!rst_n) store_write |-> !row_written[store_row]);

  a_store_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) store_write |-> store_row == rows_stored);

  a_store_padding :
  assert property (@(posedge clk) disable iff (!rst_n) store_write |-> store_data.pad == '0);

  a_stored_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored |-> rows_stored == n_reg && !stored_seen);

  a_nothing_after_stored :
  assert property (@(posedge clk) disable iff (!rst_n) stored_seen |-> !store_write && !issue);

  for (genvar index = 0; index < REG_DATA_RES; index++) begin : g_mantissa
    a_mantissa_symmetric :
    assert property (@(posedge clk) disable iff (!rst_n)
        store_write |-> store_data.res[index].i != -7'sd64 && store_data.res[index].q != -7'sd64);
  end

endmodule

bind hfs_demod_combiner hfs_demod_combiner_checker u_combiner_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (cfg.start),
    .cancel         (cfg.cancel),
    .n_rb           (n_rb),
    .n_reg          (cfg.size.n_reg),
    .reg_beats      (reg_beats),
    .read           (ring.read),
    .read_beat      (reg_base + RING_PTR_W'({row, 1'b0}) + RING_PTR_W'(antenna) * RING_PTR_W'(6)),
    .written        (ring.written),
    .released       (ring.released),
    .issue          (issue),
    .rb             (rb),
    .row            (row),
    .antenna        (antenna),
    .entry_centre   (entry_centre),
    .issue_lowest   (issue_lowest),
    .issue_highest  (issue_highest),
    .estimated      (estimated),
    .rb_release     (chan.rb_release),
    .pilot_write    (chan.write),
    .pilot_part     (chan.write_part),
    .pilot_antenna  (chan.write_antenna),
    .pilot_entry    (chan.write_entry),
    .normalize_early(normalize_early),
    .sum_done       (sum_done),
    .sum_reg_last   (sum_reg_last),
    .sum_row        (sum_row),
    .convert        (convert),
    .convert_row    (convert_row),
    .store_write    (store.write),
    .store_row      (store.write_row),
    .store_data     (store.write_data),
    .stored         (resid.stored)
);
