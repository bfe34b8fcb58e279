// ----------------------------------------------------------------------------
// hfs_rate_checker.sv : rate recovery step pipeline checks
// ----------------------------------------------------------------------------

module hfs_rate_checker
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fetch register and read grant
    input logic fetch_valid,
    input logic fetch_double,
    input logic fetch_free,

    // Select and write stages
    input logic                        select_valid,
    input logic                        select_double,
    input logic [CHAN_GROUPS-1:0]      late_of_quad,
    input logic                        write_valid,
    input logic                        write_first,
    input logic                        write_last,
    input logic                        write_double,
    input logic                        write_second,
    input logic [CHAN_GROUPS-1:0][1:0] write_column,
    input logic [CHAN_GROUPS-1:0]      write_late,

    // Code size
    input logic [N_LOG2_W-1:0] n_log2
);

  // ==========================================================================
  // Two-cycle steps
  // ==========================================================================

  // Two quads that share a column go in different write cycles
  logic column_shared;

  always_comb begin
    column_shared = 1'b0;
    for (int first = 0; first < CHAN_GROUPS; first++) begin
      for (int second = first + 1; second < CHAN_GROUPS; second++) begin
        if (write_column[first] == write_column[second]
            && write_late[first] == write_late[second]) begin
          column_shared = 1'b1;
        end
      end
    end
  end

  a_column_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_valid && write_last) || write_second |-> !column_shared);

  a_gap_after_double :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid && fetch_double && fetch_free |=> !fetch_valid);

  // The step behind a double step must not reach the write registers while
  // the second half is still to be written
  a_no_capture_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_last && write_double |-> !select_valid);

  a_second_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) write_second |-> !write_valid);

  a_double_mark_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_valid |-> select_double == (|late_of_quad));

  a_double_has_one_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_double |-> write_first && write_last);

  a_double_small_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid && fetch_double |-> (n_log2 == N_LOG2_W'(7)) || (n_log2 == N_LOG2_W'(8)));

endmodule

bind hfs_rate_recovery hfs_rate_checker u_rate_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .fetch_valid  (fetch_valid),
    .fetch_double (fetch_double),
    .fetch_free   (fetch_free),
    .select_valid (select_valid),
    .select_double(select_double),
    .late_of_quad (late_of_quad),
    .write_valid  (write_valid),
    .write_first  (write_first),
    .write_last   (write_last),
    .write_double (write_double),
    .write_second (write_second),
    .write_column (write_column),
    .write_late   (write_late),
    .n_log2       (n_log2)
);
