// ----------------------------------------------------------------------------
// hfs_chan_if.sv : channel LLR buffer write, read and ownership
// ----------------------------------------------------------------------------

interface hfs_chan_if;
  import hfs_pkg::*;

  // Writer: one quad of four LLRs per column, each column on its own row
  logic [CHAN_COLUMNS-1:0]                                we;
  logic [CHAN_COLUMNS-1:0][CHAN_ROW_W-1:0]                wrow;
  logic [CHAN_COLUMNS-1:0][QUAD_LLRS-1:0][LLR_W-1:0]      wdata;
  logic                                                   fill_done;

  // Ownership: set by fill_done, cleared by release
  logic                                                   full;

  // Reader: two rows a cycle, data registered
  logic                                                   re;
  logic [CHAN_ROW_W-1:0]                                  raddr_a;
  logic [CHAN_ROW_W-1:0]                                  raddr_b;
  logic [ROW_LLRS-1:0][LLR_W-1:0]                         rdata_a;
  logic [ROW_LLRS-1:0][LLR_W-1:0]                         rdata_b;
  logic                                                   release_buf;

  modport writer(
      output we,
      output wrow,
      output wdata,
      output fill_done,
      input full
  );

  modport buffer(
      input we,
      input wrow,
      input wdata,
      input fill_done,
      output full,
      input re,
      input raddr_a,
      input raddr_b,
      output rdata_a,
      output rdata_b,
      input release_buf
  );

  modport reader(
      input full,
      output re,
      output raddr_a,
      output raddr_b,
      input rdata_a,
      input rdata_b,
      output release_buf
  );

endinterface
