// ----------------------------------------------------------------------------
// tb_chain.sv : demodulator and decoder chain testbench
// ----------------------------------------------------------------------------

module tb_chain;

  import hfs_chain_tb_pkg::*;

  typedef enum bit {
    DEMOD,
    DECODER
  } bus_e;

  localparam int BUSES = 2;

  localparam string DEFAULT_RESET_CASE = "full_d1";

  // Image bound of a 32-CCE CORESET, command to last beat
  localparam longint unsigned IMAGE_BOUND = 480;

  // ==========================================================================
  // Clock, reset and ports
  // ==========================================================================

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    hfs_chain_tb_pkg::now <= cycle;
  end

  // APB4, one bus per block
  logic [11:0] paddr         [BUSES];
  logic        psel          [BUSES];
  logic        penable       [BUSES];
  logic        pwrite        [BUSES];
  logic [31:0] pwdata        [BUSES];
  logic [ 3:0] pstrb         [BUSES];
  logic [ 2:0] pprot         [BUSES];
  logic [31:0] prdata        [BUSES];
  logic        pready        [BUSES];
  logic        pslverr       [BUSES];
  logic        irq           [BUSES];

  // Received REs into the demodulator
  logic [63:0] source_tdata;
  logic        source_tvalid;
  logic        source_tready;
  logic        source_tlast;

  // Soft bits from the demodulator into the decoder
  logic [47:0] link_tdata;
  logic        link_tvalid;
  logic        link_tready;
  logic        link_tlast;

  // Records out of the decoder
  logic [63:0] record_tdata;
  logic        record_tvalid;
  logic        record_tready;
  logic        record_tlast;

  // ==========================================================================
  // Demodulator and decoder
  // ==========================================================================

  hfs_demod_top u_demod (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr[DEMOD]),
      .psel         (psel[DEMOD]),
      .penable      (penable[DEMOD]),
      .pwrite       (pwrite[DEMOD]),
      .pwdata       (pwdata[DEMOD]),
      .pstrb        (pstrb[DEMOD]),
      .pprot        (pprot[DEMOD]),
      .prdata       (prdata[DEMOD]),
      .pready       (pready[DEMOD]),
      .pslverr      (pslverr[DEMOD]),
      .s_axis_tdata (source_tdata),
      .s_axis_tvalid(source_tvalid),
      .s_axis_tready(source_tready),
      .s_axis_tlast (source_tlast),
      .m_axis_tdata (link_tdata),
      .m_axis_tvalid(link_tvalid),
      .m_axis_tready(link_tready),
      .m_axis_tlast (link_tlast),
      .irq          (irq[DEMOD])
  );

  hfs_top u_decoder (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr[DECODER]),
      .psel         (psel[DECODER]),
      .penable      (penable[DECODER]),
      .pwrite       (pwrite[DECODER]),
      .pwdata       (pwdata[DECODER]),
      .pstrb        (pstrb[DECODER]),
      .pprot        (pprot[DECODER]),
      .prdata       (prdata[DECODER]),
      .pready       (pready[DECODER]),
      .pslverr      (pslverr[DECODER]),
      .s_axis_tdata (link_tdata),
      .s_axis_tvalid(link_tvalid),
      .s_axis_tready(link_tready),
      .s_axis_tlast (link_tlast),
      .m_axis_tdata (record_tdata),
      .m_axis_tvalid(record_tvalid),
      .m_axis_tready(record_tready),
      .m_axis_tlast (record_tlast),
      .irq          (irq[DECODER])
  );

  // ==========================================================================
  // Bench state
  // ==========================================================================

  chain_rng               rng;
  chain_rng               source_rng;
  chain_rng               sink_rng;
  longint unsigned        max_cycles = 1_000_000;
  int                     source_gap_percent = 20;
  int                     sink_ready_percent = 70;
  int                     sink_holdoff_percent = 2;
  string                  bus_name                 [BUSES] = '{"demodulator", "decoder"};
  longint unsigned        last_write_edge;

  // Link monitor
  int                     link_beats;
  int                     link_packets;
  int                     link_expected_beats;
  int                     link_dump;
  longint unsigned        link_last_edge;

  // Record sink
  logic            [63:0] record_data              [    $];
  bit                     record_last              [    $];

  int                     reset_violations;
  int                     stability_errors;

  // ==========================================================================
  // APB4 masters
  // ==========================================================================

  task automatic apb_idle(bus_e bus);
    psel[bus]    <= 1'b0;
    penable[bus] <= 1'b0;
    pwrite[bus]  <= 1'b0;
    paddr[bus]   <= '0;
    pwdata[bus]  <= '0;
    pstrb[bus]   <= '0;
    pprot[bus]   <= '0;
  endtask

  task automatic apb_transfer(input bus_e bus, input bit write, input logic [11:0] addr,
                              input logic [31:0] wdata, output logic [31:0] rdata, output bit err);
    int waits = 0;

    // Setup
    psel[bus]    <= 1'b1;
    penable[bus] <= 1'b0;
    pwrite[bus]  <= write;
    paddr[bus]   <= addr;
    pwdata[bus]  <= write ? wdata : 32'h0;
    pstrb[bus]   <= write ? 4'b1111 : 4'b0000;
    pprot[bus]   <= 3'b000;
    @(posedge clk);

    // Access
    penable[bus] <= 1'b1;
    @(posedge clk);
    while (!pready[bus] && waits < 16) begin
      waits++;
      @(posedge clk);
    end
    check(pready[bus] && waits == 0, $sformatf(
          "%s APB: transfer at 0x%03h completes without wait states (%0d waits)",
          bus_name[bus],
          addr,
          waits
          ), 1'b1);
    rdata = prdata[bus];
    err   = pslverr[bus];
    if (write) last_write_edge = cycle;
    apb_idle(bus);
  endtask

  task automatic write_register(input bus_e bus, input logic [11:0] addr, input logic [31:0] data,
                                input string what);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    bit          err;
    apb_transfer(bus, 1'b1, addr, data, rdata, err);
    check(!err, $sformatf(
          "%s: %s write 0x%03h = 0x%08h without pslverr", what, bus_name[bus], addr, data), 1'b1);
  endtask

  task automatic read_register(input bus_e bus, input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_transfer(bus, 1'b0, addr, 32'h0, data, err);
    check(!err, $sformatf("%s read 0x%03h without pslverr", bus_name[bus], addr), 1'b1);
  endtask

  // ==========================================================================
  // Streams and monitors
  // ==========================================================================

  task automatic source_idle();
    source_tvalid <= 1'b0;
    source_tlast  <= 1'b0;
    source_tdata  <= '0;
  endtask

  task automatic send_load(chain_case load_case, output int taken);
    int count = load_case.beats.size();
    taken = 0;
    for (int beat = 0; beat < count; beat++) begin
      if (beat != 0 && source_rng.chance(source_gap_percent)) begin
        source_idle();
        repeat (source_rng.range(1, 4)) @(posedge clk);
      end
      source_tvalid <= 1'b1;
      source_tdata  <= load_case.beats[beat];
      source_tlast  <= beat == count - 1;
      do @(posedge clk); while (!(rst_n && source_tready));
      taken++;
    end
    source_idle();
  endtask

  // Soft-bit stream between the blocks, written to link_dump when one is named
  task automatic link_monitor();
    bit          holding = 1'b0;
    logic [47:0] held_data;
    bit          held_last;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        holding    = 1'b0;
        link_beats = 0;
        continue;
      end
      if (link_dump != 0 && link_tvalid && link_tready)
        $fdisplay(
            link_dump,
            "%0d %0d %012h %0d %0d",
            link_packets,
            link_beats,
            link_tdata,
            link_tlast,
            cycle
        );
      if (holding && (!link_tvalid || link_tdata != held_data || link_tlast != held_last)) begin
        stability_errors++;
        check(1'b0, $sformatf(
              "soft-bit stream: beat %012h last %0d changed to valid %0d %012h last %0d before it was taken",
              held_data,
              held_last,
              link_tvalid,
              link_tdata,
              link_tlast
              ));
      end
      check(link_tvalid || !link_tlast, "soft-bit stream: tlast low while tvalid is low", 1'b1);
      if (link_tvalid && link_tready) begin
        int full_scale = 0;
        for (int m = 0; m < LLRS_PER_BEAT; m++) begin
          if (link_tdata[LLR_BITS*m+:LLR_BITS] == 6'b100000) full_scale++;
        end
        check(
            full_scale == 0, $sformatf(
            "soft-bit stream: beat %0d %012h has every LLR within -31 to 31", link_beats, link_tdata
            ), 1'b1);
        link_beats++;
        if (link_tlast) begin
          check(link_beats == link_expected_beats, $sformatf(
                "soft-bit stream: image packet of %0d beats (%0d expected)",
                link_beats,
                link_expected_beats
                ), 1'b1);
          link_packets++;
          link_last_edge = cycle;
          link_beats = 0;
        end else begin
          check(link_beats < link_expected_beats, $sformatf(
                "soft-bit stream: beat %0d without tlast, the packet has %0d",
                link_beats,
                link_expected_beats
                ), 1'b1);
        end
        holding = 1'b0;
      end else begin
        holding   = link_tvalid;
        held_data = link_tdata;
        held_last = link_tlast;
      end
    end
  endtask

  // Record stream, with random backpressure
  task automatic record_sink();
    bit          holding = 1'b0;
    logic [63:0] held_data;
    bit          held_last;
    int          holdoff = 0;
    bit          ready;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        holding = 1'b0;
      end else begin
        if (holding && (!record_tvalid || record_tdata != held_data || record_tlast != held_last))
        begin
          stability_errors++;
          check(1'b0, $sformatf(
                "record stream: beat %016h last %0d changed to valid %0d %016h last %0d before it was taken",
                held_data,
                held_last,
                record_tvalid,
                record_tdata,
                record_tlast
                ));
        end
        check(record_tvalid || !record_tlast, "record stream: tlast low while tvalid is low", 1'b1);
        if (record_tvalid && record_tready) begin
          record_data.push_back(record_tdata);
          record_last.push_back(record_tlast);
          holding = 1'b0;
        end else begin
          holding   = record_tvalid;
          held_data = record_tdata;
          held_last = record_tlast;
        end
      end

      // Next ready
      if (holdoff > 0) holdoff--;
      else if (sink_rng.chance(sink_holdoff_percent)) holdoff = sink_rng.range(20, 200);
      ready = holdoff == 0 && sink_rng.chance(sink_ready_percent);
      record_tready <= ready;
    end
  endtask

  // No port completes a transfer while rst_n is low, and irq is low.
  task automatic reset_monitor();
    forever begin
      @(posedge clk);
      if (!rst_n && (pready[DEMOD] || pready[DECODER] || source_tready || link_tvalid
                     || link_tready || record_tvalid || irq[DEMOD] || irq[DECODER])) begin
        reset_violations++;
        if (reset_violations <= 5)
          check(1'b0, $sformatf(
                {
                  "in reset: pready %0d/%0d s_axis_tready %0d link valid %0d ready %0d",
                  " record valid %0d irq %0d/%0d, all must be low"
                },
                pready[DEMOD],
                pready[DECODER],
                source_tready,
                link_tvalid,
                link_tready,
                record_tvalid,
                irq[DEMOD],
                irq[DECODER]
                ));
      end
    end
  endtask

  task automatic watchdog();
    forever begin
      @(posedge clk);
      if (cycle >= max_cycles) begin
        check(1'b0, $sformatf("watchdog: test still running after %0d cycles", max_cycles));
        dump_state();
        close_test();
        $finish;
      end
    end
  endtask

  task automatic dump_state();
    info($sformatf(
         "link: %0d packets, %0d beats in flight, %0d record beats, source valid %0d ready %0d",
         link_packets,
         link_beats,
         record_data.size(),
         source_tvalid,
         source_tready
         ));
  endtask

  // Fails and ends the test when irq stays low for limit cycles
  task automatic wait_irq(input bus_e bus, input int limit, input string what);
    int waited = 0;
    while (!irq[bus] && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!irq[bus]) begin
      logic [31:0] status;
      logic [31:0] causes;
      check(1'b0, $sformatf("%s: no %s irq within %0d cycles", what, bus_name[bus], limit));
      dump_state();
      read_register(DEMOD, DEMOD_STATUS, status);
      read_register(DEMOD, DEMOD_IRQ_STATUS, causes);
      info($sformatf("demodulator STATUS %08h IRQ_STATUS %08h", status, causes));
      read_register(DECODER, DECODER_STATUS, status);
      read_register(DECODER, DECODER_IRQ_STATUS, causes);
      info($sformatf("decoder STATUS %08h IRQ_STATUS %08h", status, causes));
      close_test();
      $finish;
    end
  endtask

  // ==========================================================================
  // Records
  // ==========================================================================

  function automatic void check_record(chain_case load_case, chain_image image, string label,
                                       int index, int beat);
    logic           [63:0] header = record_data[beat];
    chain_desc_t           desc = image.desc[index];
    int                    outcome = image.outcome_of(index);
    chain_outcome_t        expected;
    int                    entry;
    int                    wrong_bits = 0;
    logic           [63:0] payload_beat;

    check(
        int'(header[27:20]) == desc.payload && int'(header[36:32]) == desc.level
          && int'(header[44:40]) == desc.first_cce && int'(header[15:14]) == desc.list
          && !header[19] && header[31:28] == 4'h0 && header[39:37] == 3'h0
          && header[47:45] == 3'h0,
        $sformatf(
        "%s desc %0d: header fields echo the descriptor (%s)", label, index, header_text(header)),
        1'b1);
    if (outcome < 0) return;
    expected = image.outcomes[outcome];

    // A clean DCI
    if (expected.found) begin
      if (header[7:6] != REC_FOUND) begin
        check(1'b0, $sformatf(
              "%s desc %0d (cce %0d AL %0d A %0d): FOUND with RNTI %04h expected, record %s",
              label,
              index,
              desc.first_cce,
              desc.level,
              desc.payload,
              expected.rnti,
              status_name(
                  header[7:6]
              )
              ));
        return;
      end
      entry = RNTI_PER_LIST * desc.list + int'(header[18:16]);
      for (int i = 0; i < desc.payload; i++) begin
        payload_beat = record_data[beat+1+i/64];
        if (payload_beat[i%64] != expected.bits[desc.payload-1-i]) wrong_bits++;
      end
      payload_beat = record_data[beat+1+(desc.payload-1)/64];
      for (int i = desc.payload % 64; i < 64 && desc.payload % 64 != 0; i++) begin
        if (payload_beat[i]) wrong_bits++;
      end
      check(
          load_case.rnti_enabled[entry] && load_case.rnti_value[entry] == expected.rnti
            && wrong_bits == 0,
          $sformatf(
          "%s desc %0d (cce %0d AL %0d A %0d): FOUND, entry %0d RNTI %04h (expected %04h), %0d payload bits wrong",
          label,
          index,
          desc.first_cce,
          desc.level,
          desc.payload,
          entry,
          load_case.rnti_value[entry],
          expected.rnti,
          wrong_bits
          ));
      return;
    end

    // A noise-only candidate or a wrong-RNTI DCI
    check(header[7:6] == REC_NOT_FOUND && header[63:48] == 16'h0 && header[18:16] == 3'h0,
          $sformatf(
          "%s desc %0d (cce %0d AL %0d A %0d): NOT_FOUND, record %s metric %0d",
          label,
          index,
          desc.first_cce,
          desc.level,
          desc.payload,
          status_name(
              header[7:6]
          ),
          header[63:48]
          ));
  endfunction

  function automatic void check_records(chain_case load_case, int image_index, int mark);
    chain_image image = load_case.images[image_index];
    string      label = $sformatf("%s image %0d", load_case.name, image_index);
    int         beat = mark;
    int         records = 0;
    int         seen                                                           [int];

    while (beat < record_data.size()) begin
      logic [63:0] header = record_data[beat];
      int          length = record_beats(header);
      int          index = int'(header[5:0]);
      bit          framed = beat + length <= record_data.size();
      for (int j = 0; j < length && framed; j++) begin
        if (record_last[beat+j] != (j == length - 1)) framed = 1'b0;
      end
      check(framed, $sformatf(
            "%s: record %0d of %0d beats with tlast on its last beat only (%s)",
            label,
            records,
            length,
            header_text(
                header
            )
            ), 1'b1);
      records++;
      seen[index] = seen.exists(index) ? seen[index] + 1 : 1;
      if (!framed) break;
      if (index < image.desc.size()) check_record(load_case, image, label, index, beat);
      beat += length;
    end

    check(records == image.desc.size(), $sformatf(
          "%s: %0d records for %0d descriptors", label, records, image.desc.size()), 1'b1);
    foreach (image.desc[i]) begin
      check(seen.exists(i) && seen[i] == 1, $sformatf(
            "%s: exactly one record of descriptor %0d", label, i), 1'b1);
    end
  endfunction

  // ==========================================================================
  // Case flow
  // ==========================================================================

  // Runs the case as a system would. With stop_image at or above zero it
  // returns in the middle of that image's packet, with completed low.
  task automatic run_case(input chain_case load_case, input int stop_image, output bit completed);
    logic  [31:0] value;
    int           taken;
    int           cce_count = load_case.cce_count();
    int           image_length = image_beats(cce_count);
    string        label = load_case.name;
    bit           fallback = load_case.duration == 1 && load_case.window == 1;

    completed = 1'b0;
    link_expected_beats = image_length;

    // Demodulator configuration
    write_register(DEMOD, DEMOD_MAP_LO, load_case.map[31:0], label);
    write_register(DEMOD, DEMOD_MAP_HI, 32'(load_case.map[44:32]), label);
    write_register(DEMOD, DEMOD_CORESET, load_case.coreset_word(), label);
    write_register(DEMOD, DEMOD_POSITION, load_case.position_word(), label);
    write_register(DEMOD, DEMOD_SCRAMBLE, load_case.scramble_word(), label);
    write_register(DEMOD, DEMOD_DEMOD, load_case.demod_word(), label);
    write_register(DEMOD, DEMOD_FALLBACK, load_case.fallback, label);
    write_register(DEMOD, DEMOD_IRQ_ENABLE,
                   32'(1 << DEMOD_LOAD_DONE | 1 << DEMOD_CONFIG_ERROR | 1 << DEMOD_LENGTH_ERROR),
                   label);

    // Decoder table and job configuration
    for (int entry = 0; entry < RNTI_ENTRIES; entry++)
      write_register(DECODER, DECODER_RNTI_BASE + 12'(4 * entry), load_case.rnti_word(entry),
                     label);
    write_register(DECODER, DECODER_JOB_CFG, load_case.job_cfg_word(), label);
    write_register(DECODER, DECODER_IRQ_ENABLE, 32'(1 << DECODER_JOB_DONE), label);

    // Load
    write_register(DEMOD, DEMOD_CTRL, 32'h1, {label, ": START"});
    read_register(DEMOD, DEMOD_STATUS, value);
    check(value[DEMOD_LOADING] && !value[DEMOD_READY] && int'(value[21:16]) == cce_count, $sformatf(
          "%s: LOADING 1, READY 0, CCE_COUNT %0d after START (STATUS %08h)", label, cce_count, value
          ));
    send_load(load_case, taken);
    check(taken == load_case.beats.size(), $sformatf("%s: %0d input beats taken", label, taken),
          1'b1);
    wait_irq(DEMOD, 4000, {label, ": load"});
    read_register(DEMOD, DEMOD_IRQ_STATUS, value);
    check(
        value[DEMOD_LOAD_DONE] && !value[DEMOD_CONFIG_ERROR] && !value[DEMOD_LENGTH_ERROR]
          && !value[DEMOD_IMAGE_ERROR] && value[DEMOD_NOISE_FALLBACK] == fallback,
        $sformatf(
        "%s: load of %0d beats ends with LOAD_DONE, no error, NOISE_FALLBACK %0d (IRQ_STATUS %08h)",
        label,
        taken,
        fallback,
        value
        ));
    write_register(DEMOD, DEMOD_IRQ_STATUS, value, label);
    read_register(DEMOD, DEMOD_STATUS, value);
    check(
        !value[DEMOD_LOADING] && value[DEMOD_READY] && !value[DEMOD_DRAINING]
          && value[11:8] == 4'd0 && int'(value[21:16]) == cce_count,
        $sformatf(
        "%s: READY with CCE_COUNT %0d after the load (STATUS %08h)", label, cce_count, value),
        1'b1);

    // Images, one decoder job each
    foreach (load_case.images[k]) begin
      chain_image      image = load_case.images[k];
      string           name = $sformatf("%s image %0d", label, k);
      int              mark;
      int              packets = link_packets;
      longint unsigned command_edge;

      read_register(DECODER, DECODER_STATUS, value);
      check(!value[DECODER_BUSY] && !value[DECODER_LOADED] && value[21:16] == 6'd0, $sformatf(
            "%s: decoder idle and empty before the job (STATUS %08h)", name, value), 1'b1);
      foreach (image.desc[i]) begin
        write_register(DECODER, DECODER_DESC_PUSH, desc_word(image.desc[i]), name);
      end
      mark = record_data.size();
      write_register(DECODER, DECODER_CTRL, 32'h1, {name, ": decoder START"});
      write_register(DEMOD, DEMOD_IMAGE_ID, 32'(image.n_id), name);
      write_register(DEMOD, DEMOD_IMAGE_CMD, image.command_word(), name);
      command_edge = last_write_edge;

      if (k == stop_image) begin
        int target = rng.range(1, image_length - 1);
        int waited = 0;
        while (link_beats < target && waited < 100_000) begin
          @(posedge clk);
          waited++;
        end
        check(link_beats >= target, $sformatf(
              "%s: %0d of %0d image beats passed before the reset", name, link_beats, image_length
              ));
        return;
      end

      wait_irq(DECODER, 20_000 + 10_000 * image.desc.size(), {name, ": job"});
      read_register(DECODER, DECODER_IRQ_STATUS, value);
      check(value[DECODER_JOB_DONE] && !value[DECODER_STREAM_ERR] && !value[DECODER_CONFIG_ERR],
            $sformatf("%s: JOB_DONE without STREAM_ERR or CONFIG_ERR (IRQ_STATUS %08h)", name, value
            ), 1'b1);
      write_register(DECODER, DECODER_IRQ_STATUS, value, name);
      read_register(DECODER, DECODER_STATUS, value);
      check(
          !value[DECODER_BUSY] && !value[DECODER_LOADED] && !value[DECODER_RECEIVING]
            && int'(value[13:8]) == cce_count,
          $sformatf("%s: decoder took %0d CCEs from the image (STATUS %08h)", name, cce_count, value
          ), 1'b1);
      read_register(DEMOD, DEMOD_IRQ_STATUS, value);
      check(value[DEMOD_IMAGE_DONE] && !value[DEMOD_IMAGE_ERROR] && !value[DEMOD_LENGTH_ERROR],
            $sformatf("%s: IMAGE_DONE without IMAGE_ERROR (IRQ_STATUS %08h)", name, value), 1'b1);
      write_register(DEMOD, DEMOD_IRQ_STATUS, value, name);
      read_register(DEMOD, DEMOD_STATUS, value);
      check(value[DEMOD_READY] && !value[DEMOD_IMAGING] && value[11:8] == 4'd0, $sformatf(
            "%s: READY kept, no image in progress, queue empty (STATUS %08h)", name, value), 1'b1);
      check(link_packets == packets + 1, $sformatf(
            "%s: one image packet of %0d beats on the soft-bit stream (%0d)",
            name,
            image_length,
            link_packets - packets
            ), 1'b1);
      info($sformatf(
           "%s: L %0d RNTI %04h n_ID %0d, command @%0d, last image beat @%0d",
           name,
           image.level,
           image.rnti,
           image.n_id,
           command_edge,
           link_last_edge
           ));
      if (cce_count == 32)
        check(link_last_edge - command_edge <= IMAGE_BOUND, $sformatf(
              "%s: last image beat %0d cycles after the command (bound %0d)",
              name,
              link_last_edge - command_edge,
              IMAGE_BOUND
              ));
      check_records(load_case, k, mark);
    end
    completed = 1'b1;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Both blocks reset in the middle of an image, then the case runs again.
  task automatic test_reset_mid_image(chain_case load_case);
    int          stop_image = rng.range(0, load_case.images.size() - 1);
    bit          completed;
    logic [31:0] value                                                  [BUSES];

    info($sformatf("reset in the packet of image %0d", stop_image));
    run_case(load_case, stop_image, completed);
    if (completed) return;

    // The last reset cycle carries the setup phase, so both reads complete
    // in the first cycle after the reset.
    rst_n <= 1'b0;
    repeat (rng.range(1, 5)) @(posedge clk);
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      read_register(DEMOD, DEMOD_ID, value[DEMOD]);
      read_register(DECODER, DECODER_ID, value[DECODER]);
    join
    check(value[DEMOD] == DEMOD_ID_VALUE && value[DECODER] == DECODER_ID_VALUE, $sformatf(
          "first cycle after the reset: ID reads %08h and %08h", value[DEMOD], value[DECODER]));
    check(record_tvalid == 1'b0 && link_tvalid == 1'b0,
          "nothing offered on either stream after the reset");
    record_data.delete();
    record_last.delete();

    read_register(DEMOD, DEMOD_STATUS, value[DEMOD]);
    read_register(DECODER, DECODER_STATUS, value[DECODER]);
    check(
        value[DEMOD][3:0] == 4'h0 && value[DEMOD][11:8] == 4'h0 && value[DECODER][2:0] == 3'h0
          && value[DECODER][21:16] == 6'h0,
        $sformatf(
        "both blocks idle after the reset (STATUS %08h and %08h)", value[DEMOD], value[DECODER]));

    run_case(load_case, -1, completed);
    check(completed, {load_case.name, ": case runs again in full after the reset"});
  endtask

  // ==========================================================================
  // Test control
  // ==========================================================================

  string     test = "";
  string     case_name = "";
  string     cases_dir = "dv/tests/cases";
  string     dump_path;
  int        seed = 1;
  chain_case load_case;

  initial begin
    bit completed;

    if (!$value$plusargs("TEST=%s", test)) void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cases=%s", cases_dir));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("source_gap=%d", source_gap_percent));
    void'($value$plusargs("sink_ready=%d", sink_ready_percent));
    void'($value$plusargs("sink_holdoff=%d", sink_holdoff_percent));
    hfs_chain_tb_pkg::verbose = $test$plusargs("verbose");
    link_dump = 0;
    if ($value$plusargs("link_dump=%s", dump_path)) link_dump = $fopen(dump_path, "w");
    if (!$value$plusargs("case=%s", case_name))
      case_name = test == "reset_mid_image" ? DEFAULT_RESET_CASE : test;
    $display("tb_chain: test %s, case %s, seed %0d", test, case_name, seed);

    rng              = new(seed, 1);
    source_rng       = new(seed, 2);
    sink_rng         = new(seed, 3);

    // Reset
    link_beats       = 0;
    link_packets     = 0;
    reset_violations = 0;
    stability_errors = 0;
    rst_n            = 1'b0;
    record_tready    = 1'b0;
    source_idle();
    apb_idle(DEMOD);
    apb_idle(DECODER);
    fork
      link_monitor();
      record_sink();
      reset_monitor();
      watchdog();
    join_none
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    load_case = new(case_name);
    if (load_case.load({cases_dir, "/demod_", case_name, ".load"})) begin
      check(load_case.images.size() != 0, {case_name, ": case has at least one image"});
      if (test == "reset_mid_image") test_reset_mid_image(load_case);
      else begin
        run_case(load_case, -1, completed);
        check(completed, {case_name, ": every image ran"}, 1'b1);
      end
    end

    // Quiet end
    repeat (50) @(posedge clk);
    check(link_beats == 0, $sformatf("no soft-bit beat after the last image (%0d)", link_beats));
    check(reset_violations == 0, "no port active while in reset", 1'b1);
    check(stability_errors == 0, "both streams held every beat until it was taken", 1'b1);
    close_test();
    $finish;
  end

endmodule
