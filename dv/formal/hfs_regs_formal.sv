// ----------------------------------------------------------------------------
// hfs_regs_formal.sv : proof harness of the registers and queue
// ----------------------------------------------------------------------------

module hfs_regs_formal
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [ APB_ADDR_W-1:0] paddr,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [ APB_DATA_W-1:0] pwdata,
    input logic [            3:0] pstrb,
    input logic [            2:0] pprot,
    input logic                   job_done,
    input logic                   inc_decoded,
    input logic                   inc_duplicate,
    input logic                   inc_skipped,
    input logic                   inc_invalid,
    input logic                   loaded,
    input logic                   receiving,
    input logic [CCE_COUNT_W-1:0] cce_count,
    input logic                   stream_error,
    input logic [ DESC_IDX_W-1:0] watched_desc,
    input logic [            4:0] watched_rnti
);

  localparam int WORD_W = APB_ADDR_W - 2;
  localparam int COUNT_LIMIT = QUEUE_DEPTH;

  // ==========================================================================
  // Units under proof
  // ==========================================================================

  hfs_cfg_if cfg ();
  hfs_stream_if stream ();
  hfs_desc_if desc ();

  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  assign cfg.job_done        = job_done;
  assign cfg.inc_decoded     = inc_decoded;
  assign cfg.inc_duplicate   = inc_duplicate;
  assign cfg.inc_skipped     = inc_skipped;
  assign cfg.inc_invalid     = inc_invalid;
  assign stream.loaded       = loaded;
  assign stream.receiving    = receiving;
  assign stream.cce_count    = cce_count;
  assign stream.stream_error = stream_error;

  hfs_regs #(
      .L_MAX(L_MAX)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg.regs),
      .stream (stream.regs),
      .desc   (desc.regs)
  );

  hfs_desc_queue u_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .desc (desc.queue)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  // The initial value marks the first step of every trace, which is held in
  // reset. Nothing else in the harness or the unit relies on initial values.

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // APB master and job side
  // ==========================================================================
  // The master follows APB4, with a setup phase and an access phase held
  // until pready. The job ends only while busy, counts at most 48 events of
  // each kind and never in the START cycle. The watched RNTI entry and queue
  // position are held.

  logic busy_q;
  logic start;

  always_ff @(posedge clk) begin
    if (started_q) begin
      assume (watched_desc == $past(watched_desc));
      assume (watched_rnti == $past(watched_rnti));
      if ($past(psel && (!penable || !pready))) begin
        assume (psel && penable);
        assume (paddr == $past(paddr));
        assume (pwrite == $past(pwrite));
        assume (pwdata == $past(pwdata));
        assume (pstrb == $past(pstrb));
      end
      if ($past(psel && penable && pready)) begin
        assume (!penable);
      end
    end
  end

  always_comb begin
    assume (!penable || psel);
    assume (watched_desc < DESC_IDX_W'(QUEUE_DEPTH));
    if (job_done) begin
      assume (busy_q);
    end
    if (!busy_q || start || !rst_n) begin
      assume (!inc_decoded && !inc_duplicate && !inc_skipped && !inc_invalid);
    end
  end

  // ==========================================================================
  // Reference decode
  // ==========================================================================

  logic [APB_ADDR_W-1:0] address;
  logic [    WORD_W-1:0] word;
  logic                  access;
  logic                  is_id;
  logic                  is_param;
  logic                  is_ctrl;
  logic                  is_job_cfg;
  logic                  is_status;
  logic                  is_irq_status;
  logic                  is_irq_enable;
  logic                  is_desc_push;
  logic                  is_counter;
  logic                  is_rnti;
  logic                  is_desc;
  logic [           4:0] rnti_entry;
  logic [DESC_IDX_W-1:0] desc_entry;
  logic                  mapped;
  logic                  read_only;
  logic                  locked;
  logic [           2:0] commands;
  logic                  one_command;
  logic                  config_ok;
  logic                  void_write;
  logic                  start_write;
  logic                  error;
  logic                  write_taken;

  logic [           1:0] mode_q;
  logic [           3:0] list_size_q;
  logic [           5:0] budget_q;
  logic [DESC_IDX_W-1:0] count_q;

  assign address = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign word = paddr[APB_ADDR_W-1:2];
  assign access = psel && penable && rst_n;
  assign is_id = address == 12'h000;
  assign is_param = address == 12'h004;
  assign is_ctrl = address == 12'h008;
  assign is_job_cfg = address == 12'h00C;
  assign is_status = address == 12'h010;
  assign is_irq_status = address == 12'h014;
  assign is_irq_enable = address == 12'h018;
  assign is_desc_push = address == 12'h01C;
  assign is_counter = (address >= 12'h020) && (address <= 12'h030);
  assign is_rnti = (address >= 12'h100) && (address <= 12'h17C);
  assign is_desc = (address >= 12'h200) && (address <= 12'h2BC);
  assign rnti_entry = 5'(word - 10'h040);
  assign desc_entry = DESC_IDX_W'(word - 10'h080);

  assign mapped = is_id || is_param || is_ctrl || is_job_cfg || is_status || is_irq_status
      || is_irq_enable || is_desc_push || is_counter || is_rnti || is_desc;
  assign read_only = is_id || is_param || is_status || is_counter || is_desc;
  assign locked = busy_q && (is_ctrl || is_job_cfg || is_desc_push || is_rnti);

  assign commands = pwdata[2:0];
  assign one_command = $countones(commands) <= 1;
  assign config_ok   = (list_size_q != '0) && (32'(list_size_q) <= L_MAX)
      && ((mode_q == 2'd0) || ((mode_q == 2'd1) && (count_q == '0)));

  // Faults that make a write void before START is judged
  assign void_write = (pstrb != 4'b1111) || read_only || locked
      || (is_ctrl && !one_command)
      || (is_desc_push && (count_q == DESC_IDX_W'(QUEUE_DEPTH)));

  assign start_write = access && pwrite && mapped && !void_write && is_ctrl && commands[0];
  assign error = access && (!mapped || (pwrite && (void_write || (start_write && !config_ok))));
  assign write_taken = access && pwrite && !error;
  assign start = write_taken && is_ctrl && commands[0];

  // ==========================================================================
  // Reference state
  // ==========================================================================

  logic  [ 2:0] irq_status_q;
  logic  [ 2:0] irq_enable_q;
  logic  [ 2:0] irq_events;
  logic  [15:0] rnti_value_q;
  logic         rnti_enable_q;
  desc_t        desc_entry_q;
  logic  [31:0] decoded_q;
  logic  [31:0] duplicate_q;
  logic  [31:0] skipped_q;
  logic  [31:0] invalid_q;
  logic  [31:0] cycles_q;

  assign irq_events = {error && start_write && !config_ok, stream_error, job_done};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      mode_q        <= 2'd0;
      list_size_q   <= 4'd1;
      budget_q      <= 6'd48;
      count_q       <= '0;
      irq_status_q  <= '0;
      irq_enable_q  <= '0;
      rnti_value_q  <= '0;
      rnti_enable_q <= 1'b0;
    end else begin
      if (start) begin
        busy_q <= 1'b1;
      end else if (job_done) begin
        busy_q <= 1'b0;
      end
      if (write_taken && is_job_cfg) begin
        mode_q      <= pwdata[1:0];
        list_size_q <= pwdata[11:8];
        budget_q    <= pwdata[21:16];
      end
      if (job_done || (write_taken && is_ctrl && commands[2])) begin
        count_q <= '0;
      end else if (write_taken && is_desc_push) begin
        count_q <= count_q + 1'b1;
      end
      if (write_taken && is_rnti && (rnti_entry == watched_rnti)) begin
        rnti_value_q  <= pwdata[15:0];
        rnti_enable_q <= pwdata[16];
      end
      if (write_taken && is_irq_enable) begin
        irq_enable_q <= pwdata[2:0];
      end
      irq_status_q <= (irq_status_q & ~((write_taken && is_irq_status) ? pwdata[2:0] : 3'b000))
          | irq_events;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !job_done && write_taken && is_desc_push && (count_q == watched_desc)) begin
      desc_entry_q <= '{
          rnti_list: pwdata[25:24],
          payload: pwdata[23:16],
          agg_level: pwdata[12:8],
          first_cce: pwdata[4:0]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      decoded_q   <= '0;
      duplicate_q <= '0;
      skipped_q   <= '0;
      invalid_q   <= '0;
      cycles_q    <= '0;
    end else begin
      decoded_q   <= decoded_q + 32'(inc_decoded);
      duplicate_q <= duplicate_q + 32'(inc_duplicate);
      skipped_q   <= skipped_q + 32'(inc_skipped);
      invalid_q   <= invalid_q + 32'(inc_invalid);
      if (busy_q && (cycles_q != '1)) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (inc_decoded) assume (decoded_q < 32'(COUNT_LIMIT));
    if (inc_duplicate) assume (duplicate_q < 32'(COUNT_LIMIT));
    if (inc_skipped) assume (skipped_q < 32'(COUNT_LIMIT));
    if (inc_invalid) assume (invalid_q < 32'(COUNT_LIMIT));
  end

  // ==========================================================================
  // Reference read data
  // ==========================================================================
  // Only the watched RNTI entry and queue position are compared.

  logic [APB_DATA_W-1:0] read_data;
  logic                  read_known;

  always_comb begin
    read_data  = '0;
    read_known = 1'b1;
    if (is_id) begin
      read_data = 32'h4846_5343;
    end else if (is_param) begin
      read_data = {2'b00, 6'd32, 2'b00, 6'd48, 12'd0, 4'(L_MAX)};
    end else if (is_job_cfg) begin
      read_data = {10'd0, budget_q, 4'd0, list_size_q, 6'd0, mode_q};
    end else if (is_status) begin
      read_data = {10'd0, count_q, 2'b00, cce_count, 5'd0, receiving, loaded, busy_q};
    end else if (is_irq_status) begin
      read_data = {29'd0, irq_status_q};
    end else if (is_irq_enable) begin
      read_data = {29'd0, irq_enable_q};
    end else if (address == 12'h020) begin
      read_data = decoded_q;
    end else if (address == 12'h024) begin
      read_data = duplicate_q;
    end else if (address == 12'h028) begin
      read_data = skipped_q;
    end else if (address == 12'h02C) begin
      read_data = invalid_q;
    end else if (address == 12'h030) begin
      read_data = cycles_q;
    end else if (is_rnti) begin
      read_known = rnti_entry == watched_rnti;
      read_data  = {15'd0, rnti_enable_q, rnti_value_q};
    end else if (is_desc) begin
      read_known = desc_entry == watched_desc;
      if (desc_entry < count_q) begin
        read_data = {
          6'd0,
          desc_entry_q.rnti_list,
          desc_entry_q.payload,
          3'd0,
          desc_entry_q.agg_level,
          3'd0,
          desc_entry_q.first_cce
        };
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (started_q) begin
      // Ready and error
      assert (pready == rst_n);
      assert (pslverr == error);
      if (pslverr) begin
        assert (prdata == '0);
      end
      if (access && !pwrite && read_known) begin
        assert (prdata == read_data);
      end

      // Commands to the job and the queue
      assert (cfg.start == start);
      assert (stream.discard == (write_taken && is_ctrl && commands[1]));
      assert (desc.push == (write_taken && is_desc_push));
      assert (desc.clear == (job_done || (write_taken && is_ctrl && commands[2])));

      if (rst_n) begin
        // Configuration, locked while busy
        assert (cfg.busy == busy_q);
        assert (cfg.mode == job_mode_e'(mode_q));
        assert (cfg.list_size == list_size_q);
        assert (cfg.budget == budget_q);
        assert (cfg.rnti_value[watched_rnti] == rnti_value_q);
        assert (cfg.rnti_enable[watched_rnti] == rnti_enable_q);
        assert (desc.count == count_q);
      end

      // Interrupt, registered and low in reset, events winning over W1C
      if (!rst_n) begin
        assert (!irq);
      end else if ($past(rst_n)) begin
        assert (irq == $past(|(irq_status_q & irq_enable_q)));
      end
    end
  end

  // ==========================================================================
  // Induction helpers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (u_dut.irq_status_q == irq_status_q);
      assert (u_dut.irq_enable_q == irq_enable_q);
      assert (32'(u_dut.decoded_q) == decoded_q);
      assert (32'(u_dut.duplicate_q) == duplicate_q);
      assert (32'(u_dut.skipped_q) == skipped_q);
      assert (32'(u_dut.invalid_q) == invalid_q);
      assert (u_dut.cycles_q == cycles_q);
      assert (count_q <= DESC_IDX_W'(QUEUE_DEPTH));
      if (watched_desc < count_q) begin
        assert (desc.entries[watched_desc] == desc_entry_q);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      cover ($past(start) && busy_q);
      cover ($past(
          job_done
      ) && $past(
          write_taken && is_irq_status && pwdata[0]
      ) && irq_status_q[0]);
      cover (pslverr && is_job_cfg && busy_q);
      cover (pslverr && start_write && !config_ok && !busy_q);
      cover (irq && (desc.count == 6'd2));
    end
  end

endmodule
