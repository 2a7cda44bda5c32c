// =============================================================================
// hd_host_load.sv: automaton image reader and table writer
// =============================================================================

// The header is read and checked first. The sections then follow in image
// order as bursts of up to 16 beats that stay inside 4 KB pages, each issued
// only when the beat buffer has room for all of it. Every beat is split into
// one table write per cycle. A transition carries the flag that its next
// state has outputs, taken from the output index section read before it.
module hd_host_load
  import hd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input  logic                   start,
    input  logic [HOST_ADDR_W-1:0] image_address,
    output logic                   busy,
    output logic                   done,
    output logic                   error,
    output logic                   host_error,

    // Host read channels
    output logic                   arvalid,
    input  logic                   arready,
    output logic [HOST_ADDR_W-1:0] araddr,
    output logic [            7:0] arlen,
    input  logic                   rvalid,
    output logic                   rready,
    input  logic [HOST_DATA_W-1:0] rdata,
    input  logic [            1:0] rresp,

    // Table writes to every engine
    output logic     load_valid,
    output hd_load_t load
);

  localparam logic [31:0] IMAGE_MAGIC = 32'h4341_4448;
  localparam int BEAT_BYTES_HOST = HOST_DATA_W / 8;
  localparam int BURST_MAX = 16;
  localparam int BUFFER_BEATS = 32;
  localparam int BEAT_COUNT_W = 16;
  localparam int ELEMENT_W = 18;
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES_HOST;

  typedef enum logic [2:0] {
    SEC_HEADER = 3'd0,
    SEC_CLASS  = 3'd1,
    SEC_ACTION = 3'd2,
    SEC_INDEX  = 3'd3,
    SEC_LIST   = 3'd4,
    SEC_TRANS  = 3'd5,
    SEC_END    = 3'd6
  } section_e;

  typedef enum logic [2:0] {
    S_IDLE,
    S_HEADER,
    S_RUN,
    S_DRAIN,
    S_FINISH
  } state_e;

  state_e                      state;
  section_e                    issue_section;
  logic     [ HOST_ADDR_W-1:0] issue_address;
  logic     [BEAT_COUNT_W-1:0] issue_left;
  logic     [       STATE_W:0] states;
  logic     [       STATE_W:0] entries;
  logic     [  BEAT_COUNT_W:0] outstanding;
  logic                        failed;

  // ---------------------------------------------------------------------------
  // Section table
  // ---------------------------------------------------------------------------

  function automatic logic [15:0] section_offset(section_e section);
    case (section)
      SEC_CLASS:  return 16'd64;
      SEC_ACTION: return 16'd320;
      SEC_INDEX:  return 16'd1024;
      SEC_LIST:   return 16'd17408;
      SEC_TRANS:  return 16'd32768;
      default:    return 16'd0;
    endcase
  endfunction

  function automatic logic [BEAT_COUNT_W-1:0] section_beats(
      section_e section, logic [STATE_W:0] state_count, logic [STATE_W:0] entry_count);
    case (section)
      SEC_HEADER: return BEAT_COUNT_W'(1);
      SEC_CLASS:  return BEAT_COUNT_W'(16);
      SEC_ACTION: return BEAT_COUNT_W'(32);
      SEC_INDEX:  return BEAT_COUNT_W'((BEAT_COUNT_W'(state_count) + BEAT_COUNT_W'(3)) >> 2);
      SEC_LIST:   return BEAT_COUNT_W'((BEAT_COUNT_W'(entry_count) + BEAT_COUNT_W'(7)) >> 3);
      SEC_TRANS:  return BEAT_COUNT_W'({state_count, 2'b00});
      default:    return '0;
    endcase
  endfunction

  // Elements in a section and per beat
  function automatic logic [ELEMENT_W-1:0] section_elements(
      section_e section, logic [STATE_W:0] state_count, logic [STATE_W:0] entry_count);
    case (section)
      SEC_CLASS:  return ELEMENT_W'(256);
      SEC_ACTION: return ELEMENT_W'(PATTERNS);
      SEC_INDEX:  return ELEMENT_W'(state_count);
      SEC_LIST:   return ELEMENT_W'(entry_count);
      SEC_TRANS:  return ELEMENT_W'({state_count, 5'b00000});
      default:    return '0;
    endcase
  endfunction

  function automatic logic [4:0] beat_elements(section_e section);
    case (section)
      SEC_CLASS, SEC_ACTION: return 5'd16;
      SEC_INDEX:             return 5'd4;
      default:               return 5'd8;
    endcase
  endfunction

  function automatic section_e next_section(section_e section, logic [STATE_W:0] entry_count);
    case (section)
      SEC_HEADER: return SEC_CLASS;
      SEC_CLASS:  return SEC_ACTION;
      SEC_ACTION: return SEC_INDEX;
      SEC_INDEX:  return (entry_count == '0) ? SEC_TRANS : SEC_LIST;
      SEC_LIST:   return SEC_TRANS;
      default:    return SEC_END;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------

  logic [BEAT_COUNT_W-1:0] page_left;
  logic [BEAT_COUNT_W-1:0] burst;
  logic [             6:0] buffer_free;
  logic                    issue_open;
  logic                    ar_fire;
  logic                    r_fire;
  logic                    beat_pop;
  logic                    host_read_error;

  assign page_left = BEAT_COUNT_W'(PAGE_BEATS) - BEAT_COUNT_W'(issue_address[11:4]);

  always_comb begin
    burst = issue_left;
    if (burst > BEAT_COUNT_W'(BURST_MAX)) begin
      burst = BEAT_COUNT_W'(BURST_MAX);
    end
    if (burst > page_left) begin
      burst = page_left;
    end
  end

  assign issue_open = ((state == S_HEADER) && (issue_section == SEC_HEADER)) ||
      ((state == S_RUN) && (issue_section != SEC_END) && !failed);
  assign arvalid = rst_n && issue_open && (issue_left != '0) && (7'(burst) <= buffer_free);
  assign araddr = issue_address;
  assign arlen = 8'(burst - 1'b1);
  assign ar_fire = arvalid && arready;
  assign rready = 1'b1;
  assign host_read_error = rresp inside {2'b10, 2'b11};
  assign r_fire = rvalid;

  // Buffer room counts beats requested and not yet split
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_free <= 7'(BUFFER_BEATS);
    end else begin
      buffer_free <= buffer_free - (ar_fire ? 7'(burst) : 7'd0) + 7'(beat_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + (ar_fire ? (BEAT_COUNT_W + 1)'(burst) : '0) -
          (BEAT_COUNT_W + 1)'(r_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------

  typedef struct packed {
    section_e               section;
    logic                   error;
    logic [HOST_DATA_W-1:0] data;
  } beat_t;

  // Beat sections follow the issue order, because one ID keeps responses in order
  logic                        beat_valid;
  beat_t                       beat;
  beat_t                       fill_beat;
  logic                        buffer_ready;
  section_e                    fill_section;
  logic     [BEAT_COUNT_W-1:0] fill_left;

  /* verilator lint_off PINCONNECTEMPTY */
  // The room count above keeps the buffer from filling
  hd_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BUFFER_BEATS)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_fire),
      .in_ready (buffer_ready),
      .in_data  (fill_beat),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign fill_beat = '{section: fill_section, error: host_read_error, data: rdata};

  // Section of each arriving beat
  always_ff @(posedge clk) begin
    if (start && state == S_IDLE) begin
      fill_section <= SEC_HEADER;
      fill_left    <= BEAT_COUNT_W'(1);
    end else if (r_fire) begin
      if (fill_left == BEAT_COUNT_W'(1)) begin
        fill_section <= next_section(fill_section, entries);
        fill_left    <= section_beats(next_section(fill_section, entries), states, entries);
      end else begin
        fill_left <= fill_left - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  logic        header_seen;
  logic        header_good;
  logic [31:0] header_states;
  logic [31:0] header_entries;
  logic        split_done;

  assign header_seen = beat_valid && (beat.section == SEC_HEADER);
  assign header_states = beat.data[63:32];
  assign header_entries = beat.data[95:64];
  assign header_good    = !beat.error && (beat.data[31:0] == IMAGE_MAGIC) &&
      (header_states != '0) && (header_states <= 32'(STATES)) &&
      (header_entries <= 32'(OUTPUT_LIST_ENTRIES));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= S_IDLE;
      failed     <= 1'b0;
      done       <= 1'b0;
      error      <= 1'b0;
      host_error <= 1'b0;
    end else begin
      done       <= 1'b0;
      error      <= 1'b0;
      host_error <= r_fire && host_read_error;
      case (state)
        S_IDLE: begin
          failed <= 1'b0;
          if (start) begin
            // The image must start on a beat boundary
            state  <= (image_address[3:0] == '0) ? S_HEADER : S_FINISH;
            failed <= image_address[3:0] != '0;
          end
        end
        S_HEADER: begin
          if (header_seen) begin
            state  <= header_good ? S_RUN : S_DRAIN;
            failed <= !header_good;
          end
        end
        S_RUN: begin
          if ((r_fire && host_read_error) || failed) begin
            state  <= S_DRAIN;
            failed <= 1'b1;
          end else if (split_done) begin
            state <= S_FINISH;
          end
        end
        S_DRAIN: begin
          if (outstanding == '0 && !beat_valid) begin
            state <= S_FINISH;
          end
        end
        default: begin
          done  <= !failed;
          error <= failed;
          state <= S_IDLE;
        end
      endcase
    end
  end

  assign busy = state != S_IDLE;

  always_ff @(posedge clk) begin
    if (header_seen && header_good) begin
      states  <= (STATE_W + 1)'(header_states);
      entries <= (STATE_W + 1)'(header_entries);
    end
  end

  // Issue pointer. Section addresses are registered from the image address,
  // which holds during a load, one for every code of the section type, and a
  // burst step adds into the low 12 bits with the page number incremented
  // beside it, so no long carry follows the burst choice. The first section
  // after the header takes its registered address too, which keeps the
  // image address port off the issue pointer's sum.
  localparam int SECTION_CODES = 1 << $bits(section_e);

  logic [ HOST_ADDR_W-1:0] section_address    [SECTION_CODES];
  logic [ HOST_ADDR_W-1:0] section_offset_wide[SECTION_CODES];
  logic [ HOST_ADDR_W-1:0] issue_step;
  logic [            12:0] step_low;
  logic [HOST_ADDR_W-13:0] next_page;

  always_comb begin
    for (int section = 0; section < SECTION_CODES; section++) begin
      section_offset_wide[section] = HOST_ADDR_W'(section_offset(section_e'(section)));
    end
  end

  always_ff @(posedge clk) begin
    for (int section = 0; section < SECTION_CODES; section++) begin
      section_address[section] <= image_address + section_offset_wide[section];
    end
  end

  assign step_low = {1'b0, issue_address[11:0]} + 13'({burst, 4'b0000});
  assign next_page = issue_address[HOST_ADDR_W-1:12] + 1'b1;
  assign issue_step = step_low[12] ? {next_page, step_low[11:0]} :
      {issue_address[HOST_ADDR_W-1:12], step_low[11:0]};

  always_ff @(posedge clk) begin
    if (state == S_IDLE) begin
      issue_section <= SEC_HEADER;
      issue_address <= image_address;
      issue_left    <= BEAT_COUNT_W'(1);
    end else if (state == S_HEADER && header_seen) begin
      issue_section <= SEC_CLASS;
      issue_address <= section_address[SEC_CLASS];
      issue_left    <= section_beats(SEC_CLASS, '0, '0);
    end else if (ar_fire && state == S_RUN) begin
      if (issue_left == burst) begin
        issue_section <= next_section(issue_section, entries);
        issue_address <= section_address[next_section(issue_section, entries)];
        issue_left <= section_beats(next_section(issue_section, entries), states, entries);
      end else begin
        issue_address <= issue_step;
        issue_left    <= issue_left - burst;
      end
    end else if (ar_fire) begin
      issue_left <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat split
  // ---------------------------------------------------------------------------

  logic     [          4:0] part;
  logic     [ELEMENT_W-1:0] element;
  logic     [ELEMENT_W-1:0] element_now;
  section_e                 split_section;
  logic                     part_last;
  logic                     element_live;
  logic                     split_valid;
  logic                     split_take;

  // The element number restarts with each section
  assign element_now = (beat.section != split_section) ? '0 : element;
  assign split_valid = beat_valid && (beat.section != SEC_HEADER) && (state != S_IDLE);
  assign split_take = split_valid && !failed;
  assign part_last = part == beat_elements(beat.section) - 1'b1;
  assign element_live = element_now < section_elements(beat.section, states, entries);
  assign beat_pop     = beat_valid && ((beat.section == SEC_HEADER) || failed ||
      (split_valid && part_last));
  assign split_done   = split_take && (beat.section == SEC_TRANS) &&
      (element_now + ELEMENT_W'(1) == section_elements(
      SEC_TRANS, states, entries
  ));

  always_ff @(posedge clk) begin
    if (state == S_IDLE) begin
      part          <= '0;
      element       <= '0;
      split_section <= SEC_CLASS;
    end else if (split_take) begin
      split_section <= beat.section;
      part          <= part_last ? '0 : part + 1'b1;
      element       <= element_now + 1'b1;
    end
  end

  // Only the used bits of each element are taken
  logic [CLASS_W-1:0] byte_part;
  logic [STATE_W-1:0] half_part;
  logic [       27:0] word_part;

  assign byte_part = beat.data[8*part[3:0]+:CLASS_W];
  assign half_part = beat.data[16*part[2:0]+:STATE_W];
  assign word_part = beat.data[32*part[1:0]+:28];

  // ---------------------------------------------------------------------------
  // Table write pipeline
  // ---------------------------------------------------------------------------

  localparam int OUTPUT_BIT = STATE_W;
  localparam int LIST_SELECT_BIT = 16;

  logic                   write_valid;
  hd_load_t               write;
  logic                   has_output_write;
  logic     [STATE_W-1:0] has_output_state;
  logic                   has_output_value;
  logic                   has_output_read;
  logic     [STATE_W-1:0] has_output_next;
  logic                   has_output_data;
  logic                   write_is_transition;

  always_comb begin
    write         = '0;
    write.address = 17'(element_now);
    case (beat.section)
      SEC_CLASS: begin
        write.target = LOAD_CLASS_MAP;
        write.data   = 32'(byte_part);
      end
      SEC_ACTION: begin
        write.target = LOAD_ACTION;
        write.data   = 32'(byte_part[1:0]);
      end
      SEC_INDEX: begin
        write.target = LOAD_OUTPUT_LIST;
        write.data   = 32'(word_part);
      end
      SEC_LIST: begin
        write.target                   = LOAD_OUTPUT_LIST;
        write.address[LIST_SELECT_BIT] = 1'b1;
        write.data                     = 32'(half_part[PATTERN_W-1:0]);
      end
      default: begin
        write.target = LOAD_TRANSITION;
        write.data   = 32'(half_part);
      end
    endcase
  end

  assign has_output_write = split_take && element_live && (beat.section == SEC_INDEX);
  assign has_output_state = element_now[STATE_W-1:0];
  assign has_output_value = word_part[27:16] != '0;
  assign has_output_read  = split_take && element_live && (beat.section == SEC_TRANS);
  assign has_output_next  = half_part;

  hd_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(STATES)
  ) u_has_output (
      .clk          (clk),
      .write_enable (has_output_write),
      .write_address(has_output_state),
      .write_data   (has_output_value),
      .read_enable  (has_output_read),
      .read_address (has_output_next),
      .read_data    (has_output_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= split_take && element_live;
    end
  end

  always_ff @(posedge clk) begin
    write_is_transition <= beat.section == SEC_TRANS;
  end

  logic     write_q_valid;
  hd_load_t write_q;

  always_ff @(posedge clk) begin
    if (split_valid) begin
      write_q <= write;
    end
  end

  assign write_q_valid = write_valid;

  // The flag joins the transition one cycle later, from the RAM read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else begin
      load_valid <= write_q_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_q_valid) begin
      load <= write_q;
      if (write_is_transition) begin
        load.data[OUTPUT_BIT] <= has_output_data;
      end
    end
  end

endmodule
