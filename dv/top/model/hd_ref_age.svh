// =============================================================================
// hd_ref_age.svh: idle expiry, load sweeps and flow-end record times
// =============================================================================

// A flow in HBM expires at the first tick that fires at or after its
// deadline, its last time plus its state's timeout. The model does not follow
// the wheel's position. A frame or the end of a run before the deadline keeps
// the flow; one later than the deadline plus a tick and the slack finds it
// expired; anything between is open and counted, and a test that needs a
// single outcome must avoid it.
class hd_ref_age;
  longint unsigned tick_ns;
  int unsigned     timeout_est;
  int unsigned     timeout_closing;
  int unsigned     timeout_closed;
  int unsigned     timeout_udp;
  longint unsigned slack_ns;
  int              open_flows;
  string           open_text    [$];

  // Flow-end record times, by index of the model's event
  longint unsigned earliest     [int];
  longint unsigned latest       [int];

  function new(longint unsigned tick = 0);
    tick_ns  = tick;
    slack_ns = 3000;
  endfunction

  function longint unsigned timeout_ns(hd_flow_state_e state);
    int unsigned units;
    case (state)
      FLOW_ESTABLISHED:         units = timeout_est;
      FLOW_FIN_WAIT, FLOW_CLOSING: units = timeout_closing;
      FLOW_UDP:                 units = timeout_udp;
      default:                  units = timeout_closed;
    endcase
    return 1024 * longint'(units);
  endfunction

  function longint unsigned deadline(hd_ref_flow flow);
    return longint'(flow.last_time) + timeout_ns(flow.state);
  endfunction

  // 0 in HBM at time now, 1 expired before it, 2 either
  function int status(hd_ref_flow flow, longint unsigned now);
    longint unsigned limit;
    if (tick_ns == 0 || !flow.record || flow.closed) return 0;
    limit = deadline(flow);
    if (now < limit) return 0;
    if (now >= limit + tick_ns + slack_ns) return 1;
    return 2;
  endfunction

  function void expire(hd_ref_model model, hd_ref_flow flow);
    int index;
    model.seg.teardown(model, flow, -1);
    index = model.events.size();
    flow.end_reason = END_EXPIRY;
    flow.dirs[0].take_end_bytes();
    flow.dirs[1].take_end_bytes();
    model.add_flow_end(flow);
    earliest[index] = deadline(flow);
    latest[index]   = deadline(flow) + tick_ns + slack_ns;
    flow.closed = 1'b1;
    flow.record = 1'b0;
    flow.ctx    = 1'b0;
  endfunction

  function void open(hd_ref_flow flow, longint unsigned now, string what);
    open_flows++;
    open_text.push_back($sformatf("flow %08x %s: %s at %0d, deadline %0d", flow.desc.flow_id,
                                  flow.state.name(), what, now, deadline(flow)));
  endfunction

  // The flow a frame at time ts meets: the same one, or after its expiry a
  // fresh one under the same key
  function hd_ref_flow before_frame(hd_ref_model model, hd_ref_flow flow, hd_ref_desc desc,
                                    longint unsigned ts);
    case (status(flow, ts))
      1: begin
        hd_ref_flow fresh = new(desc);
        expire(model, flow);
        // The ended flow stays counted among the inserted ones, under a
        // name of its own and left out of the table check
        flow.unchecked = 1'b1;
        model.flows[$sformatf("%s#%0d", desc.key_text, model.events.size())] = flow;
        model.flows[desc.key_text] = fresh;
        return fresh;
      end
      2: open(flow, ts, "frame");
      default: ;
    endcase
    return flow;
  endfunction

  // Expiries up to time now of flows that saw no later frame
  function void finish(hd_ref_model model, longint unsigned now);
    foreach (model.flow_order[i]) begin
      hd_ref_flow flow = model.flows[model.flow_order[i]];
      case (status(flow, now))
        1: expire(model, flow);
        2: open(flow, now, "end of run");
        default: ;
      endcase
    end
  endfunction

  // A completed sweep has saved the current load number in every record,
  // and a record saved under another number restarts at the root
  function void sweep(hd_ref_model model);
    foreach (model.flows[k]) begin
      hd_ref_flow flow = model.flows[k];
      if (!flow.record || flow.load == model.load_number) continue;
      flow.dirs[0].astate = 0;
      flow.dirs[1].astate = 0;
      flow.load = model.load_number;
    end
  endfunction

  // Teardown records are formed at the write-back after their last frame,
  // expiry records within a tick and the slack after the deadline
  function void bound_teardowns(hd_ref_model model);
    foreach (model.events[i]) begin
      hd_end_body_t body;
      if (model.events[i].hdr.kind != EVENT_FLOW_END || earliest.exists(i)) continue;
      body = hd_end_body_t'(model.events[i].body);
      earliest[i] = longint'(body.last_time);
      latest[i]   = longint'(body.last_time) + tick_ns + slack_ns;
    end
  endfunction

  // Each written flow-end record takes the window of an expected record
  // with the same fields; records that match none are reported elsewhere
  function void check_times(hd_ref_scoreboard sb, hd_ref_model model);
    int pending[string][$];
    int checked = 0;
    bound_teardowns(model);
    foreach (model.events[i]) begin
      if (model.events[i].hdr.kind == EVENT_FLOW_END) begin
        pending[hd_ref_scoreboard::event_text(model.events[i])].push_back(i);
        if (model.alternates.exists(i)) begin
          foreach (model.alternates[i][a]) begin
            pending[hd_ref_scoreboard::event_text(model.alternates[i][a])].push_back(i);
          end
        end
      end
    end
    foreach (sb.got_events[g]) begin
      string key;
      int index;
      longint unsigned at;
      if (sb.got_events[g].hdr.kind != EVENT_FLOW_END) continue;
      key = hd_ref_scoreboard::event_text(sb.got_events[g]);
      if (!pending.exists(key) || pending[key].size() == 0) continue;
      index = pending[key].pop_front();
      at = longint'(sb.got_events[g].hdr.time_ns);
      checked++;
      if (at < earliest[index] || at > latest[index]) begin
        sb.error($sformatf("flow-end record of flow %08x reason %0d at %0d ns, expected %0d to %0d",
                           sb.got_events[g].hdr.flow_id, sb.got_events[g].hdr.reason, at,
                           earliest[index], latest[index]));
      end
    end
    sb.note($sformatf("%0d flow-end record times checked", checked));
  endfunction
endclass
