// ----------------------------------------------------------------------------
// hfs_regs_checker.sv : APB, lock, interrupt and queue assertions
// ----------------------------------------------------------------------------

module hfs_regs_checker
  import hfs_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq,
    input logic                  busy,
    input logic [     IRQ_W-1:0] irq_status,
    input logic [     IRQ_W-1:0] irq_enable,
    input logic                  start,
    input logic                  job_done,
    input logic                  stream_error,
    input logic                  discard,
    input logic                  push,
    input logic                  clear,
    input logic [DESC_IDX_W-1:0] count
);

  // ==========================================================================
  // Transfer decode
  // ==========================================================================

  logic [APB_ADDR_W-1:0] address;
  logic                  access;
  logic [APB_ADDR_W-1:0] rnti_end;
  logic [APB_ADDR_W-1:0] desc_end;
  logic                  rnti_range;
  logic                  desc_range;
  logic                  mapped;
  logic                  lockable;

  assign address = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign access = psel && penable && pready;
  assign rnti_end = REG_RNTI_BASE + APB_ADDR_W'(4 * RNTI_ENTRIES);
  assign desc_end = REG_DESC_BASE + APB_ADDR_W'(4 * QUEUE_DEPTH);
  assign rnti_range = (address >= REG_RNTI_BASE) && (address < rnti_end);
  assign desc_range = (address >= REG_DESC_BASE) && (address < desc_end);
  assign mapped = (address <= REG_CNT_CYCLES) || rnti_range || desc_range;
  assign lockable   = (address == REG_CTRL) || (address == REG_JOB_CFG)
      || (address == REG_DESC_PUSH) || rnti_range;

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

  // Slave side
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

  a_locked_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && lockable && busy |-> pslverr);

  a_full_queue_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && (address == REG_DESC_PUSH) && (count >= DESC_IDX_W'(QUEUE_DEPTH))
      |-> pslverr);

  a_read_of_write_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pwrite && ((address == REG_CTRL) || (address == REG_DESC_PUSH))
      |-> !pslverr && (prdata == '0));

  // ==========================================================================
  // Commands and job state
  // ==========================================================================

  a_start_from_single_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> access && pwrite && !pslverr && (address == REG_CTRL) && (pwdata[2:0] == 3'b001));

  a_commands_only_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      start || discard || push |-> access && pwrite && !pslverr && !busy);

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_start_sets_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> busy);

  a_done_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> busy);

  a_done_clears_busy :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |=> !busy);

  a_busy_steady :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !job_done |=> busy);

  a_idle_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !start |=> !busy);

  a_done_clears_queue :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> clear);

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

  a_job_done_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |=> irq_status[IRQ_JOB_DONE_BIT]);

  a_stream_error_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_error |=> irq_status[IRQ_STREAM_ERR_BIT]);

  // ==========================================================================
  // Descriptor queue
  // ==========================================================================

  a_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DESC_IDX_W'(QUEUE_DEPTH));

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < DESC_IDX_W'(QUEUE_DEPTH));

  a_push_appends :
  assert property (@(posedge clk) disable iff (!rst_n) push && !clear |=> count == $past(
      count
  ) + 1'b1);

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == '0);

  a_count_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !push && !clear |=> $stable(count));

endmodule

bind hfs_regs hfs_regs_checker u_regs_checker (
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
    .busy        (busy_q),
    .irq_status  (irq_status_q),
    .irq_enable  (irq_enable_q),
    .start       (cfg.start),
    .job_done    (cfg.job_done),
    .stream_error(stream.stream_error),
    .discard     (stream.discard),
    .push        (desc.push),
    .clear       (desc.clear),
    .count       (desc.count)
);
