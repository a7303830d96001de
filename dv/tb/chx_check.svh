// Value checks on the line contents that the agents see

typedef class chx_axi_mem;

class chx_check;
  chx_axi_mem      mem              [     4];
  longint unsigned base             [line_t];
  longint unsigned stores           [line_t];
  bit              store_seen       [line_t][longint unsigned];
  bit              full_line        [line_t];
  bit              cut_line         [line_t];
  longint unsigned seen_counter[int]                           [line_t];
  longint unsigned seen_lane[int]                              [line_t] [4];
  longint unsigned lane_issued      [line_t]                   [     4];
  longint unsigned lane_done        [line_t][int];
  bit              random_init;
  int              seed;

  // A reset loses what was in flight, so the checks restart from memory. Lane sequence numbers
  // keep counting because memory can still hold values written before the reset.
  function void reset_history();
    stores.delete();
    store_seen.delete();
    seen_counter.delete();
    seen_lane.delete();
    lane_done.delete();
    base.delete();
  endfunction

  // Power-on contents of a line that memory has never written
  function line_data_t init_line(line_t line);
    line_data_t d = '0;
    bit [31:0] h = 32'h9e3779b9 * (line[31:0] ^ 32'(seed)) ^ {line[33:32], 30'h0};
    if (full_line.exists(line)) return full_pattern(-1, 0);
    for (int w = 5; w < 8; w++) d[w*64+:64] = {h, line[31:0] ^ 32'(w)};
    if (random_init) d[63:0] = {32'h0, h ^ 32'h5a5a_0000};
    return d;
  endfunction

  // Whole-line write by I/O agent io: every word names the writer and its sequence
  function line_data_t full_pattern(int io, longint unsigned seq);
    line_data_t d;
    for (int w = 0; w < 8; w++) d[w*64+:64] = {8'(io), 8'(w), 48'(seq)};
    return d;
  endfunction

  function bit full_consistent(line_data_t d);
    for (int w = 1; w < 8; w++)
    if (d[w*64+56+:8] != d[56+:8] || d[w*64+:48] != d[0+:48] || d[w*64+48+:8] != 8'(w)) return 0;
    return d[48+:8] == 0;
  endfunction

  // A fence can cut a burst between its beats, so each 32-byte beat may come from another write
  function bit beats_consistent(line_data_t d);
    for (int b = 0; b < 2; b++)
    for (int w = 4 * b; w < 4 * b + 4; w++)
    if (d[w*64+56+:8] != d[b*256+56+:8] || d[w*64+:48] != d[b*256+:48] || d[w*64+48+:8] != 8'(w))
      return 0;
    return 1;
  endfunction

  function bit whole_line_ok(line_t line, line_data_t d);
    return full_consistent(d) || (cut_line.exists(line) && beats_consistent(d));
  endfunction

  // Writes in flight when a slice is fenced may reach memory or not, each burst beat on its own.
  // The testbench cannot see which writes were still inside the slice, so every whole-line write
  // line of the slice may stay torn from then on.
  function void fence_slice(int slice);
    foreach (full_line[line]) if (slice_of(line) == slice) cut_line[line] = 1;
  endfunction

  // Counter base is taken from memory the first time a line is used after reset
  function void touch(line_t line);
    if (!base.exists(line)) base[line] = counter_of(mem[slice_of(line)].peek(line));
  endfunction

  function void store(int agent, line_t line, longint unsigned value);
    stores[line] = stores.exists(line) ? stores[line] + 1 : 1;
    if (full_line.exists(line))
      chx_log::error($sformatf("store to whole-line write line %h", line));
    if (store_seen.exists(line) && store_seen[line].exists(value))
      chx_log::error(
          $sformatf(
          "agent %0d line %h: counter value %0d stored twice (lost update)", agent, line, value));
    store_seen[line][value] = 1;
    if (base.exists(line) && value > base[line] + stores[line])
      chx_log::error(
          $sformatf(
          "agent %0d line %h: counter %0d beyond %0d stores", agent, line, value, stores[line]));
    seen_counter[agent][line] = value;
  endfunction

  function void load(int agent, line_t line, line_data_t data);
    if (full_line.exists(line)) begin
      if (!whole_line_ok(line, data))
        chx_log::error($sformatf(
                       "agent %0d line %h: torn whole-line write %h", agent, line, data[127:0]));
      return;
    end
    begin
      longint unsigned c = counter_of(data);
      longint unsigned limit = (base.exists(
          line
      ) ? base[line] : 0) + (stores.exists(
          line
      ) ? stores[line] : 0);
      if (seen_counter.exists(
              agent
          ) && seen_counter[agent].exists(
              line
          ) && c < seen_counter[agent][line])
        chx_log::error($sformatf(
                       "agent %0d line %h: counter went back from %0d to %0d",
                       agent,
                       line,
                       seen_counter[agent][line],
                       c
                       ));
      if (base.exists(line) && c > limit)
        chx_log::error(
            $sformatf("agent %0d line %h: counter %0d ahead of %0d stores", agent, line, c, limit));
      seen_counter[agent][line] = c;
    end
    for (int io = 0; io < 4; io++) begin
      longint unsigned v = lane_value(data, io);
      if (seen_lane.exists(
              agent
          ) && seen_lane[agent].exists(
              line
          ) && v < seen_lane[agent][line][io])
        chx_log::error($sformatf(
                       "agent %0d line %h: lane %0d went back from %0d to %0d",
                       agent,
                       line,
                       io,
                       seen_lane[agent][line][io],
                       v
                       ));
      if (v > (lane_issued.exists(line) ? lane_issued[line][io] : 0))
        chx_log::error($sformatf(
                       "agent %0d line %h: lane %0d value %0d never written", agent, line, io, v));
      seen_lane[agent][line][io] = v;
    end
  endfunction

  function longint unsigned next_lane(line_t line, int io);
    if (!lane_issued.exists(line)) for (int i = 0; i < 4; i++) lane_issued[line][i] = 0;
    lane_issued[line][io]++;
    return lane_issued[line][io];
  endfunction

  function void lane_written(line_t line, int io, longint unsigned value);
    lane_done[line][io] = value;
  endfunction

  // Final contents of a line once traffic has drained
  function void final_line(line_t line, line_data_t data, string where);
    if (full_line.exists(line)) begin
      if (!whole_line_ok(line, data))
        chx_log::error($sformatf("line %h torn at end (%s)", line, where));
      return;
    end
    if (base.exists(line)) begin
      longint unsigned expect_value = base[line] + (stores.exists(line) ? stores[line] : 0);
      if (counter_of(data) != expect_value)
        chx_log::error($sformatf(
                       "line %h counter %0d at end (%s), expected %0d",
                       line,
                       counter_of(
                           data
                       ),
                       where,
                       expect_value
                       ));
    end
    if (lane_done.exists(line))
      foreach (lane_done[line][io])
      if (lane_value(data, io) != lane_done[line][io])
        chx_log::error($sformatf(
                       "line %h lane %0d is %0d at end (%s), expected %0d",
                       line,
                       io,
                       lane_value(
                           data, io
                       ),
                       where,
                       lane_done[line][io]
                       ));
  endfunction
endclass
