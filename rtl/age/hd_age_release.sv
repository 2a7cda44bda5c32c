// =============================================================================
// hd_age_release.sv: aged retained spans towards the retained store
// =============================================================================

// A visit whose control task let go of one or both spans of its flow waits
// here until each released direction has gone out on the age port, one
// request per direction. The spans are kept by visit, so a stalled store can
// hold at most one entry per visit and never loses one.
module hd_age_release
  import hd_pkg::*;
#(
    parameter  int VISITS  = 32,
    localparam int VISIT_W = $clog2(VISITS)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Outcome of a control task that released spans
    input logic                          capture_valid,
    input logic            [VISIT_W-1:0] capture_visit,
    input hd_timer_entry_t               capture_entry,
    input hd_ret_done_t                  capture_done,

    // Visit whose releases have all been taken
    output logic               finish_valid,
    output logic [VISIT_W-1:0] finish_visit,

    hd_ret_age_if.age ret_age
);

  typedef struct packed {
    hd_timer_entry_t entry;
    hd_ret_done_t    done;
  } stored_t;

  // ---------------------------------------------------------------------------
  // Store by visit
  // ---------------------------------------------------------------------------

  logic    [ VISITS-1:0] pending;
  logic                  pick_found;
  logic    [VISIT_W-1:0] pick_visit;
  logic                  load;
  logic                  loaded;
  logic    [VISIT_W-1:0] loaded_visit;
  stored_t               stored;
  logic                  active;
  logic    [VISIT_W-1:0] active_visit;
  logic    [        1:0] remaining;
  stored_t               current;
  stored_t               captured;

  assign captured = '{entry: capture_entry, done: capture_done};

  hd_ram_1r1w #(
      .WIDTH($bits(stored_t)),
      .DEPTH(VISITS)
  ) u_spans (
      .clk          (clk),
      .write_enable (capture_valid),
      .write_address(capture_visit),
      .write_data   (captured),
      .read_enable  (load),
      .read_address (pick_visit),
      .read_data    (stored)
  );

  hd_prio_enc #(
      .N(VISITS)
  ) u_pick (
      .request(pending),
      .index  (pick_visit),
      .found  (pick_found)
  );

  // One visit is emptied at a time. The next is read while the last
  // direction of the current one goes out.
  assign load = rst_n && !clear && pick_found && !loaded && (!active || finish_valid);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pending <= '0;
      loaded  <= 1'b0;
      active  <= 1'b0;
    end else begin
      for (int visit = 0; visit < VISITS; visit++) begin
        if (capture_valid && capture_visit == VISIT_W'(visit)) begin
          pending[visit] <= 1'b1;
        end else if (load && pick_visit == VISIT_W'(visit)) begin
          pending[visit] <= 1'b0;
        end
      end

      loaded <= load;

      if (loaded) begin
        active <= 1'b1;
      end else if (finish_valid) begin
        active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      loaded_visit <= pick_visit;
    end
    if (loaded) begin
      active_visit <= loaded_visit;
      current      <= stored;
    end
  end

  // ---------------------------------------------------------------------------
  // Age port
  // ---------------------------------------------------------------------------

  logic take;
  logic send_dir;

  assign send_dir = !remaining[0];
  assign take = ret_age.valid && ret_age.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      remaining <= '0;
    end else if (loaded) begin
      remaining <= stored.done.released;
    end else if (take) begin
      remaining[send_dir] <= 1'b0;
    end
  end

  assign ret_age.valid = active && !finish_valid && remaining != '0;
  assign ret_age.rel = '{
          slot: current.entry.slot,
          flow_id: current.entry.flow_id,
          dir: send_dir,
          span: current.done.span[send_dir]
      };

  // A visit is finished once its last direction is taken, or at once when
  // its control task released nothing
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      finish_valid <= 1'b0;
    end else begin
      finish_valid <= active && !finish_valid &&
          (remaining == '0 || (take && (remaining == 2'b01 || remaining == 2'b10)));
    end
  end

  assign finish_visit = active_visit;

endmodule
