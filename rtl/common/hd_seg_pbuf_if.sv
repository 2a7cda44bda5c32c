// =============================================================================
// hd_seg_pbuf_if.sv: page reservation and frame write for read-back
// =============================================================================

interface hd_seg_pbuf_if;
  import hd_pkg::*;

  logic                    res_valid;
  logic                    res_ready;
  logic     [    PAGE_W:0] res_pages;
  logic                    wr_valid;
  logic                    wr_ready;
  logic     [  DATA_W-1:0] wr_data;
  logic                    wr_first;
  logic                    wr_last;
  logic     [         6:0] wr_bytes;
  hd_desc_t                wr_desc;
  logic     [HANDLE_W-1:0] wr_handle;

  // A reservation is granted only while it leaves 1,130 pages free, and the
  // frame written after it takes exactly the pages reserved. wr_handle is
  // valid with wr_ready on a first beat, wr_desc with wr_valid on a last beat.
  modport seg(
      output res_valid,
      output res_pages,
      input res_ready,
      output wr_valid,
      output wr_data,
      output wr_first,
      output wr_last,
      output wr_bytes,
      output wr_desc,
      input wr_ready,
      input wr_handle
  );
  modport pbuf(
      input res_valid,
      input res_pages,
      output res_ready,
      input wr_valid,
      input wr_data,
      input wr_first,
      input wr_last,
      input wr_bytes,
      input wr_desc,
      output wr_ready,
      output wr_handle
  );
endinterface
