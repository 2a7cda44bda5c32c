// =============================================================================
// hd_frame_wr_if.sv: frame beats from the parser into the frame store
// =============================================================================

interface hd_frame_wr_if;
  import hd_pkg::*;

  logic                valid;
  logic                ready;
  logic [  DATA_W-1:0] data;
  logic                first;
  logic                last;
  logic [         6:0] bytes;
  logic [HANDLE_W-1:0] handle;

  // handle names the frame being written and is valid with ready on a first beat
  modport src(
      output valid,
      output data,
      output first,
      output last,
      output bytes,
      input ready,
      input handle
  );
  modport dst(
      input valid,
      input data,
      input first,
      input last,
      input bytes,
      output ready,
      output handle
  );
endinterface
