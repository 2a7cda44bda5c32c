// =============================================================================
// hd_tb_pkg.sv: frame and burst records of the top testbench
// =============================================================================

`timescale 1ns / 1ps

package hd_tb_pkg;

  typedef byte unsigned bytes_t[$];

  localparam int STREAM_BYTES = 64;
  localparam int AXI_MAX_DATA_W = 512;
  localparam int AXI_MAX_STRB_W = AXI_MAX_DATA_W / 8;

  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------

  /* verilator lint_off DECLFILENAME */
  // The package holds the classes of the environment
  // On ingress ts is stamped with the arrival time when the first beat is
  // offered. On egress id is the id of the ingress frame with the same ts, or
  // -1 when no accepted ingress frame has that timestamp.
  class hd_frame;
    bytes_t          data;
    longint unsigned ts;
    bit              mirror;
    int              id;

    function new();
      ts     = 0;
      mirror = 1'b0;
      id     = -1;
    endfunction

    function hd_frame clone();
      hd_frame copy = new();
      copy.data   = data;
      copy.ts     = ts;
      copy.mirror = mirror;
      copy.id     = id;
      return copy;
    endfunction

    function string sprint();
      return $sformatf("frame id %0d, %0d bytes, ts %0d, mirror %0b", id, data.size(), ts, mirror);
    endfunction
  endclass

  function automatic hd_frame make_frame(bytes_t data, int id = -1);
    hd_frame frame = new();
    frame.data = data;
    frame.id   = id;
    return frame;
  endfunction

  function automatic bytes_t random_bytes(int length);
    bytes_t data;
    for (int i = 0; i < length; i++) begin
      data.push_back(8'($urandom));
    end
    return data;
  endfunction

  // Index of the first differing byte, or -1 when both are equal
  function automatic int first_difference(bytes_t expected, bytes_t actual);
    int common = (expected.size() < actual.size()) ? expected.size() : actual.size();
    for (int i = 0; i < common; i++) begin
      if (expected[i] != actual[i]) begin
        return i;
      end
    end
    return (expected.size() == actual.size()) ? -1 : common;
  endfunction

  function automatic string hex_bytes(bytes_t data, int first = 0, int count = 16);
    string text = "";
    for (int i = first; i < first + count && i < data.size(); i++) begin
      text = {text, $sformatf("%02x", data[i])};
    end
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Lines and words
  // ---------------------------------------------------------------------------

  // Byte k of a bus word is bits [8k+7:8k]
  function automatic bytes_t word_to_bytes(bit [AXI_MAX_DATA_W-1:0] word, int bytes);
    bytes_t data;
    for (int i = 0; i < bytes; i++) begin
      data.push_back(word[8*i+:8]);
    end
    return data;
  endfunction

  function automatic bit [AXI_MAX_DATA_W-1:0] bytes_to_word(bytes_t data, int first = 0);
    bit [AXI_MAX_DATA_W-1:0] word = '0;
    for (int i = 0; i < AXI_MAX_STRB_W && first + i < data.size(); i++) begin
      word[8*i+:8] = data[first+i];
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI bursts
  // ---------------------------------------------------------------------------

  // One AXI4 burst as seen by a slave model or issued by a master model. The
  // times are in ps of simulated time. Lint does not follow the fields' use
  // through handles in the models.
  /* verilator lint_off UNUSEDSIGNAL */
  class hd_axi_burst;
    int                          id;
    bit     [              63:0] addr;
    int                          beats;
    int                          beats_sent;
    bit                          is_write;
    bit     [AXI_MAX_DATA_W-1:0] data       [$];
    bit     [AXI_MAX_STRB_W-1:0] strb       [$];
    bit     [               1:0] resp       [$];
    longint                      issue_ps;
    longint                      due_ps;
    longint                      done_ps;
    longint                      order;
    bit                          done;
    bit                          aborted;

    function new();
      beats_sent = 0;
      done       = 1'b0;
      aborted    = 1'b0;
    endfunction

    function bit any_error();
      foreach (resp[i]) begin
        if (resp[i] != AXI_OKAY) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  // Contents of the memory words that no write has reached, supplied by a
  // test in place of writing every word
  virtual class hd_tb_backing;
    pure virtual function bit line(bit [63:0] addr, output bit [AXI_MAX_DATA_W-1:0] data);
  endclass

  function automatic longint now_ps();
    return longint'($realtime * 1000.0);
  endfunction

endpackage
