// =============================================================================
// hd_ref_automaton.svh: Aho-Corasick builder, image writer and scanner
// =============================================================================

class hd_ref_automaton;
  bytes_t       patterns     [  $];
  int           actions      [  $];
  bit     [4:0] class_map    [256];
  int           states;
  int           next_state   [  $];
  int           outputs      [  $] [$];
  int           output_total;

  // Bytes that occur in the patterns get classes 1 to 31 in order of first
  // use, every other byte class 0. More than 31 distinct bytes share classes,
  // and the automaton then matches class strings, as the hardware does.
  function void add(bytes_t pattern, int action);
    patterns.push_back(pattern);
    actions.push_back(action);
  endfunction

  function void build();
    int used = 0;
    int fail[$];
    int order[$];
    bit seen[256];

    foreach (class_map[b]) class_map[b] = '0;
    foreach (patterns[p]) begin
      foreach (patterns[p][i]) begin
        if (!seen[patterns[p][i]]) begin
          seen[patterns[p][i]] = 1'b1;
          class_map[patterns[p][i]] = 5'(1 + used % (CLASSES - 1));
          used++;
        end
      end
    end

    // Trie, -1 marks a missing edge
    states = 1;
    next_state.delete();
    outputs.delete();
    repeat (CLASSES) next_state.push_back(-1);
    outputs.push_back('{});
    foreach (patterns[p]) begin
      int state = 0;
      foreach (patterns[p][i]) begin
        int symbol = int'(class_map[patterns[p][i]]);
        if (next_state[state*CLASSES+symbol] < 0) begin
          next_state[state*CLASSES+symbol] = states;
          repeat (CLASSES) next_state.push_back(-1);
          outputs.push_back('{});
          states++;
        end
        state = next_state[state*CLASSES+symbol];
      end
      outputs[state].push_back(p);
    end

    // Failure links in breadth-first order, completing the table
    fail = '{};
    repeat (states) fail.push_back(0);
    for (int c = 0; c < CLASSES; c++) begin
      int child = next_state[c];
      if (child < 0) begin
        next_state[c] = 0;
      end else begin
        fail[child] = 0;
        order.push_back(child);
      end
    end
    while (order.size() > 0) begin
      int state = order.pop_front();
      int inherited[$] = outputs[fail[state]];
      foreach (inherited[i]) outputs[state].push_back(inherited[i]);
      for (int c = 0; c < CLASSES; c++) begin
        int child = next_state[state*CLASSES+c];
        if (child < 0) begin
          next_state[state*CLASSES+c] = next_state[fail[state]*CLASSES+c];
        end else begin
          fail[child] = next_state[fail[state]*CLASSES+c];
          order.push_back(child);
        end
      end
    end
    output_total = 0;
    foreach (outputs[s]) output_total += outputs[s].size();
  endfunction

  // Next state after one byte; hits receives the patterns that end there
  function int step(int state, byte unsigned value, ref int hits[$]);
    int symbol;
    int next;
    symbol = int'(class_map[value]);
    next   = next_state[state*CLASSES+symbol];
    hits   = outputs[next];
    return next;
  endfunction

  // Image of the specification's loader format
  function bytes_t image();
    bytes_t data;
    int entry = 0;
    int listed[$];
    data = '{};
    repeat (32768 + 64 * states) data.push_back(8'h00);
    put_le(data, 0, 32'h4341_4448, 4);
    put_le(data, 4, 32'(states), 4);
    put_le(data, 8, 32'(output_total), 4);
    for (int b = 0; b < 256; b++) data[64+b] = 8'(class_map[b]);
    foreach (actions[p]) data[320+p] = 8'(actions[p]);
    for (int s = 0; s < states; s++) begin
      put_le(data, 1024 + 4 * s, {4'd0, 12'(outputs[s].size()), 16'(entry)}, 4);
      listed = outputs[s];
      foreach (listed[i]) begin
        put_le(data, 17408 + 2 * entry, 32'(listed[i]), 2);
        entry++;
      end
      for (int c = 0; c < CLASSES; c++) begin
        put_le(data, 32768 + 64 * s + 2 * c, 32'(next_state[s*CLASSES+c]), 2);
      end
    end
    return data;
  endfunction

  static function void put_le(ref bytes_t data, input int at, input bit [31:0] value,
                              input int count);
    for (int i = 0; i < count; i++) data[at+i] = value[8*i+:8];
  endfunction
endclass
