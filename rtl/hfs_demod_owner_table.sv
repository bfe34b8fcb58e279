// ----------------------------------------------------------------------------
// hfs_demod_owner_table.sv : REG bundle owner table and candidate match
// ----------------------------------------------------------------------------

module hfs_demod_owner_table
  import hfs_demod_pkg::*;
#(
    localparam int OWNER_W = $clog2(MAX_CCE)
) (
    input logic clk,
    input logic rst_n,

    // Shadow configuration, held from start
    input  logic                start,
    input  logic                interleaved,
    input  logic [         2:0] bundle_size,
    input  logic [         2:0] interleaver_size,
    input  logic [         9:0] shift,
    input  logic [BUNDLE_W-1:0] n_bundles,
    output logic                ready,

    // Candidate match
    input  logic [    OWNER_W-1:0] first_cce,
    input  logic [    OWNER_W-1:0] cce_mask,
    output logic [MAX_BUNDLES-1:0] members
);

  localparam int SHIFT_W = 10;
  localparam int STEP_W = $clog2(SHIFT_W);
  localparam int SIZE_W = 3;
  localparam int SUB_W = 2;

  typedef enum logic [1:0] {
    TABLE_IDLE,
    TABLE_REDUCE,
    TABLE_BUILD,
    TABLE_DONE
  } table_state_t;

  table_state_t                state_q;
  logic         [  STEP_W-1:0] step_q;
  logic         [BUNDLE_W-1:0] shift_remainder_q;
  logic         [  SIZE_W-1:0] column_remainder_q;
  logic         [BUNDLE_W-1:0] columns_q;

  logic         [  SIZE_W-1:0] rows;
  logic         [   SUB_W-1:0] bundles_per_cce;
  logic         [ SHIFT_W-1:0] shift_used;

  // ==========================================================================
  // Interleaver shape
  // ==========================================================================

  // A non-interleaved CORESET runs the same counters with one row and no
  // shift, so f(x) = x falls out.
  assign rows       = interleaved ? interleaver_size : SIZE_W'(1);
  assign shift_used = interleaved ? shift : '0;

  always_comb begin
    case (bundle_size)
      3'd2:    bundles_per_cce = SUB_W'(3);
      3'd3:    bundles_per_cce = SUB_W'(2);
      default: bundles_per_cce = SUB_W'(1);
    endcase
  end

  // ==========================================================================
  // Shift reduction
  // ==========================================================================
  // One bit a cycle, most significant first. The same steps divide N_B by R
  // for the column count C over the low BUNDLE_W bits.

  logic [  BUNDLE_W:0] shift_trial;
  logic [BUNDLE_W-1:0] shift_reduced;
  logic [    SIZE_W:0] column_trial;
  logic [  STEP_W-1:0] bit_index;
  logic                quotient_step;

  assign bit_index = STEP_W'(SHIFT_W - 1) - step_q;
  assign quotient_step = bit_index < STEP_W'(BUNDLE_W);
  assign shift_trial = {shift_remainder_q, shift_used[bit_index]};
  assign column_trial = {column_remainder_q, n_bundles[bit_index[2:0]]};
  assign shift_reduced = shift_trial >= {1'b0, n_bundles} ?
      BUNDLE_W'(shift_trial - {1'b0, n_bundles}) : BUNDLE_W'(shift_trial);

  always_ff @(posedge clk) begin
    if (!rst_n || state_q == TABLE_IDLE || start) begin
      step_q             <= '0;
      shift_remainder_q  <= '0;
      column_remainder_q <= '0;
      columns_q          <= '0;
    end else if (state_q == TABLE_REDUCE) begin
      step_q            <= step_q + 1'b1;
      shift_remainder_q <= shift_reduced;

      if (quotient_step) begin
        if (column_trial >= {1'b0, rows}) begin
          column_remainder_q <= SIZE_W'(column_trial - {1'b0, rows});
          columns_q          <= {columns_q[BUNDLE_W-2:0], 1'b1};
        end else begin
          column_remainder_q <= SIZE_W'(column_trial);
          columns_q          <= {columns_q[BUNDLE_W-2:0], 1'b0};
        end
      end
    end
  end

  // ==========================================================================
  // Table build
  // ==========================================================================
  // x steps through the bundles with r inner and c outer, so f(x) moves by C
  // inside a column and restarts at c + 1 + n_shift for the next one.

  logic [BUNDLE_W-1:0] position_q;
  logic [BUNDLE_W-1:0] column_position_q;
  logic [  SIZE_W-1:0] row_q;
  logic [BUNDLE_W-1:0] remaining_q;
  logic [ OWNER_W-1:0] owner_q;
  logic [   SUB_W-1:0] bundle_in_cce_q;

  logic [  BUNDLE_W:0] position_sum;
  logic [BUNDLE_W-1:0] position_next;
  logic [BUNDLE_W-1:0] column_next;
  logic                write;

  // The shadow changes with start, so a build cut short by it stops at once
  assign write = (state_q == TABLE_BUILD) && !start;
  assign position_sum = {1'b0, position_q} + {1'b0, columns_q};
  assign position_next = position_sum >= {1'b0, n_bundles} ?
      BUNDLE_W'(position_sum - {1'b0, n_bundles}) : BUNDLE_W'(position_sum);
  assign column_next = column_position_q + 1'b1 == n_bundles ? '0 : column_position_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position_q        <= '0;
      column_position_q <= '0;
      row_q             <= '0;
      remaining_q       <= '0;
      owner_q           <= '0;
      bundle_in_cce_q   <= '0;
    end else if (state_q == TABLE_REDUCE) begin
      // The last reduction step leaves n_shift mod N_B here
      position_q        <= shift_reduced;
      column_position_q <= shift_reduced;
      row_q             <= '0;
      remaining_q       <= n_bundles - 1'b1;
      owner_q           <= '0;
      bundle_in_cce_q   <= '0;
    end else if (write) begin
      remaining_q <= remaining_q - 1'b1;

      if (row_q == rows - 1'b1) begin
        row_q             <= '0;
        column_position_q <= column_next;
        position_q        <= column_next;
      end else begin
        row_q      <= row_q + 1'b1;
        position_q <= position_next;
      end

      if (bundle_in_cce_q == bundles_per_cce - 1'b1) begin
        bundle_in_cce_q <= '0;
        owner_q <= owner_q + 1'b1;
      end else begin
        bundle_in_cce_q <= bundle_in_cce_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= TABLE_IDLE;
    end else if (start) begin
      state_q <= TABLE_REDUCE;
    end else begin
      case (state_q)
        TABLE_REDUCE: begin
          if (step_q == STEP_W'(SHIFT_W - 1)) begin
            state_q <= TABLE_BUILD;
          end
        end
        TABLE_BUILD: begin
          if (remaining_q == '0) begin
            state_q <= TABLE_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  assign ready = state_q == TABLE_DONE;

  // ==========================================================================
  // Owners
  // ==========================================================================

  // Entries at or above N_B keep an older CORESET's owners and are masked.
  logic [OWNER_W-1:0] owners_q[MAX_BUNDLES];

  always_ff @(posedge clk) begin
    if (write) begin
      owners_q[position_q] <= owner_q;
    end
  end

  for (genvar b = 0; b < MAX_BUNDLES; b++) begin : g_match
    logic in_table;

    assign in_table   = BUNDLE_W'(b) < n_bundles;
    assign members[b] = in_table && (((owners_q[b] ^ first_cce) & cce_mask) == '0);
  end

endmodule
