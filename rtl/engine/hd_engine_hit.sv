// =============================================================================
// hd_engine_hit.sv: hit block writer for both lanes
// =============================================================================

// A block goes out whole: two header words, then the entry words read from
// the lane's buffer. The lane waits for done before it refills the buffer.
module hd_engine_hit
  import hd_pkg::*;
#(
    localparam int HIT_COUNT_W = $clog2(HIT_BLOCK_MAX + 1),
    localparam int HIT_WORD_W  = $clog2(HIT_BLOCK_MAX / (HOST_DATA_W / 32))
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ENGINE_W-1:0] engine_index,

    // Lane buffers
    input  logic [     LANES-1:0]                  flush_valid,
    input  logic [     LANES-1:0][HIT_COUNT_W-1:0] flush_count,
    input  logic [     LANES-1:0]                  flush_continuation,
    output logic [     LANES-1:0]                  flush_done,
    output logic [HIT_WORD_W-1:0]                  flush_word,
    input  logic [     LANES-1:0][HOST_DATA_W-1:0] flush_data,

    // Header fields of each lane's task
    input logic [LANES-1:0][          7:0] header_dir,
    input logic [LANES-1:0][         31:0] header_slot,
    input logic [LANES-1:0][FLOW_ID_W-1:0] header_flow_id,
    input logic [LANES-1:0][         63:0] header_base_offset,
    input logic [LANES-1:0][   TIME_W-1:0] header_timestamp,

    // Hit ring port
    hd_hit_if.src hit
);

  typedef enum logic [1:0] {
    HIT_IDLE,
    HIT_HEADER_LOW,
    HIT_HEADER_HIGH,
    HIT_ENTRIES
  } hit_state_e;

  hit_state_e                    state;
  logic                          lane;
  logic                          last_lane;
  logic        [ HIT_WORD_W-1:0] word;
  logic        [ HIT_WORD_W-1:0] last_word;
  hd_hit_hdr_t                   header;
  logic                          word_valid;
  logic                          word_ready;
  logic        [HOST_DATA_W-1:0] word_data;
  logic                          word_last;
  logic                          word_fire;
  logic                          pick;
  logic        [HIT_COUNT_W-1:0] count;

  // Alternate when both lanes wait
  assign pick = (flush_valid[0] && flush_valid[1]) ? !last_lane : flush_valid[1];
  assign count = flush_count[lane];

  assign header = '{
          marker: HIT_MARKER,
          entries: 16'(count),
          dir: header_dir[lane],
          flags: {7'd0, flush_continuation[lane]},
          engine: 16'(engine_index),
          slot: header_slot[lane],
          flow_id: header_flow_id[lane],
          base_offset: header_base_offset[lane],
          timestamp: header_timestamp[lane]
      };

  assign word_valid = state != HIT_IDLE;
  assign word_fire = word_valid && word_ready;
  assign flush_word = word;

  always_comb begin
    case (state)
      HIT_HEADER_LOW:  word_data = header[HOST_DATA_W-1:0];
      HIT_HEADER_HIGH: word_data = header[2*HOST_DATA_W-1:HOST_DATA_W];
      default:         word_data = flush_data[lane];
    endcase
  end

  assign word_last = (state == HIT_ENTRIES) && (word == last_word);

  // Done in the cycle of the last word, so the lane drops its request as the
  // writer returns to idle
  always_comb begin
    flush_done       = '0;
    flush_done[lane] = word_fire && word_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= HIT_IDLE;
      lane      <= 1'b0;
      last_lane <= 1'b1;
    end else begin
      case (state)
        HIT_IDLE: begin
          if (flush_valid != '0) begin
            state     <= HIT_HEADER_LOW;
            lane      <= pick;
            last_lane <= pick;
          end
        end
        HIT_HEADER_LOW: begin
          if (word_fire) begin
            state <= HIT_HEADER_HIGH;
          end
        end
        HIT_HEADER_HIGH: begin
          if (word_fire) begin
            state <= HIT_ENTRIES;
          end
        end
        default: begin
          if (word_fire && word_last) begin
            state <= HIT_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == HIT_HEADER_HIGH) begin
      word      <= '0;
      last_word <= HIT_WORD_W'((count - 1'b1) >> 2);
    end else if (state == HIT_ENTRIES && word_fire) begin
      word <= word + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  logic [HOST_DATA_W:0] slice_out;

  hd_reg_slice #(
      .WIDTH(HOST_DATA_W + 1)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_valid),
      .in_ready (word_ready),
      .in_data  ({word_last, word_data}),
      .out_valid(hit.valid),
      .out_ready(hit.ready),
      .out_data (slice_out)
  );

  assign hit.last = slice_out[HOST_DATA_W];
  assign hit.data = slice_out[HOST_DATA_W-1:0];

endmodule
