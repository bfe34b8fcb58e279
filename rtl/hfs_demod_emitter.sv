// ----------------------------------------------------------------------------
// hfs_demod_emitter.sv : image emitter from the data store
// ----------------------------------------------------------------------------

module hfs_demod_emitter
  import hfs_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hfs_demod_cfg_if.unit      cfg,
    hfs_demod_load_if.emitter  load,
    hfs_demod_cmd_if.emitter   cmd,
    hfs_demod_store_if.emitter store,

    // Image stream
    output logic [OUT_BEAT_W-1:0] m_axis_tdata,
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic                  m_axis_tlast
);

  // Five items cover the credit loop from a read to its items leaving the
  // FIFO, so the stream runs at one beat a cycle. Four leave gaps.
  localparam int ITEM_DEPTH = 5;
  localparam int ITEM_LLRS = REG_DATA_RES;
  localparam int ITEM_W = ITEM_LLRS * LLR_W;
  localparam int OWNER_W = $clog2(MAX_CCE);

  // ==========================================================================
  // Commands
  // ==========================================================================

  logic table_ready;
  logic take;
  logic active;
  logic no_candidates;

  // ABORT only empties the queue, so a packet in flight always finishes
  assign take          = cmd.valid && !active && table_ready && !cfg.start;
  assign no_candidates = (cfg.size.n_cce >> cmd.command.level_log2) == '0;

  assign cmd.take      = take;
  assign cmd.busy      = active;

  // ==========================================================================
  // Owner table
  // ==========================================================================

  logic [    OWNER_W-1:0] first_cce;
  logic [    OWNER_W-1:0] cce_mask;
  logic [MAX_BUNDLES-1:0] members;

  hfs_demod_owner_table u_owner_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (cfg.start),
      .interleaved     (cfg.cfg.interleaved),
      .bundle_size     (cfg.cfg.bundle_size),
      .interleaver_size(cfg.cfg.interleaver_size),
      .shift           (cfg.cfg.shift),
      .n_bundles       (cfg.size.n_bundles),
      .ready           (table_ready),
      .first_cce       (first_cce),
      .cce_mask        (cce_mask),
      .members         (members)
  );

  // ==========================================================================
  // Scan
  // ==========================================================================

  logic read_first;
  logic read_last;
  logic item_taken;

  hfs_demod_scan #(
      .ITEM_DEPTH(ITEM_DEPTH)
  ) u_scan (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (take),
      .level_log2 (cmd.command.level_log2),
      .n_cce      (cfg.size.n_cce),
      .duration   (cfg.cfg.duration),
      .bundle_size(cfg.cfg.bundle_size),
      .first_cce  (first_cce),
      .cce_mask   (cce_mask),
      .members    (members),
      .read       (store.read),
      .read_row   (store.read_row),
      .read_first (read_first),
      .read_last  (read_last),
      .item_taken (item_taken)
  );

  // ==========================================================================
  // LLRs
  // ==========================================================================

  logic [         30:0] c_init;
  logic                 scramble_step;
  logic                 scramble_restart;
  logic [ITEM_LLRS-1:0] scramble_bits;
  logic                 item_valid;
  logic [   ITEM_W-1:0] item_llrs;
  logic                 item_last;

  // (n_RNTI 2^16 + n_ID) mod 2^31 drops bit 15 of n_RNTI
  assign c_init = {cmd.command.rnti[14:0], cmd.command.n_id};

  hfs_demod_scrambler u_scrambler (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (take),
      .c_init (c_init),
      .step   (scramble_step),
      .restart(scramble_restart),
      .bits   (scramble_bits)
  );

  hfs_demod_llr u_llr (
      .clk             (clk),
      .rst_n           (rst_n),
      .read            (store.read),
      .read_first      (read_first),
      .read_last       (read_last),
      .read_res        (store.read_data.res),
      .read_exponent   (store.read_exponent),
      .gain            (load.gain),
      .gain_shift      (load.gain_shift),
      .scramble_step   (scramble_step),
      .scramble_restart(scramble_restart),
      .scramble_bits   (scramble_bits),
      .item_valid      (item_valid),
      .item_llrs       (item_llrs),
      .item_last       (item_last)
  );

  // ==========================================================================
  // Packing and output
  // ==========================================================================

  hfs_demod_packer #(
      .ITEM_DEPTH(ITEM_DEPTH)
  ) u_packer (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (take),
      .n_cce        (cfg.size.n_cce),
      .no_candidates(no_candidates),
      .active       (active),
      .done         (cmd.done),
      .item_valid   (item_valid),
      .item_llrs    (item_llrs),
      .item_last    (item_last),
      .item_taken   (item_taken),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast)
  );

endmodule
