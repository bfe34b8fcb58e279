// ----------------------------------------------------------------------------
// hfs_demod_regs_checker.sv : demodulator APB, queue, READY and irq assertions
// ----------------------------------------------------------------------------

module hfs_demod_regs_checker
  import hfs_demod_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    // APB
    input logic [             11:0] paddr,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic [             31:0] pwdata,
    input logic [              3:0] pstrb,
    input logic [             31:0] prdata,
    input logic                     pready,
    input logic                     pslverr,
    // Interrupt
    input logic                     irq,
    input logic [   IRQ_CAUSES-1:0] irq_status,
    input logic [   IRQ_CAUSES-1:0] irq_enable,
    // Load and image state
    input logic                     loading,
    input logic                     ready,
    input logic                     imaging,
    input logic                     start,
    input logic                     abort,
    input logic                     cancel,
    input logic                     load_done,
    input logic                     length_error,
    // Command queue
    input logic                     push,
    input logic                     clear,
    input logic                     take,
    input logic                     valid,
    input logic                     image_done,
    input logic [QUEUE_COUNT_W-1:0] count
);

  // ==========================================================================
  // Transfer decode
  // ==========================================================================

  logic [11:0] address;
  logic        access;
  logic        mapped;
  logic        read_only;
  logic        write_only;
  logic        start_write;
  logic        cmd_write;
  logic        level_ok;

  assign address = {paddr[11:2], 2'b00};
  assign access = psel && penable && pready;
  assign mapped = (address <= ADDR_FALLBACK)
      || ((address >= ADDR_NOISE_ENERGY_LO) && (address <= ADDR_GAIN));
  assign read_only = (address == ADDR_ID) || (address == ADDR_PARAM)
      || (address == ADDR_STATUS) || (address >= ADDR_NOISE_ENERGY_LO);
  assign write_only = (address == ADDR_CTRL) || (address == ADDR_IMAGE_CMD);
  assign start_write = access && pwrite && (address == ADDR_CTRL) && (pwdata[1:0] == 2'b01)
      && (pstrb == 4'b1111);
  assign cmd_write = access && pwrite && (address == ADDR_IMAGE_CMD) && (pstrb == 4'b1111);
  assign level_ok = (pwdata[4:0] == 5'd1) || (pwdata[4:0] == 5'd2) || (pwdata[4:0] == 5'd4)
      || (pwdata[4:0] == 5'd8) || (pwdata[4:0] == 5'd16);

  // ==========================================================================
  // APB protocol
  // ==========================================================================

  // Master side, checks the testbench
  a_apb_enable_in_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_apb_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // Slave side, checked in reset too
  a_pready_is_reset :
  assert property (@(posedge clk) pready == rst_n);

  a_pslverr_in_access :
  assert property (@(posedge clk) pslverr |-> access);

  a_refused_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> prdata == '0);

  a_unmapped_refused :
  assert property (@(posedge clk) disable iff (!rst_n) access && !mapped |-> pslverr);

  a_partial_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && (pstrb != 4'b1111) |-> pslverr);

  a_read_only_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && mapped && read_only |-> pslverr);

  a_read_of_write_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pwrite && write_only |-> !pslverr && (prdata == '0));

  a_two_commands_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && (address == ADDR_CTRL) && (pwdata[1:0] == 2'b11) |-> pslverr);

  // ==========================================================================
  // START and ABORT
  // ==========================================================================

  a_busy_start_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_write && (loading || imaging || (count != '0)) |-> pslverr);

  a_start_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> $past(
      start_write && !pslverr && !loading && !imaging && (count == '0)
  ));

  a_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n) start_write && !pslverr |=> start);

  a_start_loads :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> loading && !ready);

  a_abort_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> $past(
      access && pwrite && (address == ADDR_CTRL) && (pwdata[1:0] == 2'b10) && !pslverr
  ));

  a_abort_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && (address == ADDR_CTRL) && (pwdata[1:0] == 2'b10)
      && (pstrb == 4'b1111) |-> !pslverr);

  a_cancel_with_cause :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |-> abort || $past(length_error));

  // ==========================================================================
  // READY
  // ==========================================================================

  a_ready_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ready) |-> $past(load_done));

  // A reset of one cycle clears READY with rst_n high again in the next cycle.
  a_ready_cleared_by_command :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      ready
  ) |-> start || abort || $past(
      !rst_n
  ));

  a_ready_not_loading :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> !loading);

  a_ready_low_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !ready);

  // ==========================================================================
  // Command queue
  // ==========================================================================

  a_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= QUEUE_COUNT_W'(QUEUE_DEPTH));

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> (count < QUEUE_COUNT_W'(QUEUE_DEPTH)) || take);

  a_push_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> cmd_write && level_ok);

  a_bad_level_refused :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_write && !level_ok |-> pslverr);

  a_full_queue_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_write && (count == QUEUE_COUNT_W'(QUEUE_DEPTH)) && !take |-> pslverr && !push);

  a_take_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> valid && !imaging);

  a_valid_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) valid == (ready && (count != '0)));

  a_count_moves :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> count == $past(
      count + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(take)
  ));

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == '0);

  a_abort_clears :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> count == '0);

  // LOADING falls with a length error, and the queue empties at the end of
  // that cycle.
  a_queue_needs_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count != '0) && !length_error |-> loading || ready);

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_enable)
  ));

  a_irq_low_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> !irq);

  a_image_done_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n) image_done |=> irq_status[IRQ_IMAGE_DONE]);

  a_length_error_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      length_error |=> irq_status[IRQ_LENGTH_ERROR]);

  a_bad_level_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_write && !level_ok |=> irq_status[IRQ_IMAGE_ERROR]);

  a_load_done_event :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ready) |-> irq_status[IRQ_LOAD_DONE]);

endmodule

bind hfs_demod_regs hfs_demod_regs_checker u_regs_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .paddr       (paddr),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq         (irq),
    .irq_status  (irq_status_q),
    .irq_enable  (irq_enable_q),
    .loading     (loading),
    .ready       (ready_q),
    .imaging     (cmd.busy),
    .start       (cfg.start),
    .abort       (cfg.abort),
    .cancel      (cfg.cancel),
    .load_done   (load.done),
    .length_error(load.length_error),
    .push        (push),
    .clear       (clear),
    .take        (cmd.take),
    .valid       (cmd.valid),
    .image_done  (cmd.done),
    .count       (queue_count)
);
