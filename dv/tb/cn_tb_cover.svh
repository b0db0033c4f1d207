// Functional cover points of the instance testbench, counted from the ports and the case.
typedef class cn_tb_dram;

class cn_tb_cover;

  // REGISTER OFFSETS
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_FAULT_INFO = 12'h040;
  localparam bit [11:0] REG_ECC_INJECT_CTRL = 12'h0A0;
  localparam bit [11:0] REG_RING = 12'h100;

  cn_tb_dram dram;
  int unsigned counts[string];

  // what the case and the ports have shown
  string layer_kinds[bit [39:0]];  // kind named by the case, by descriptor address
  bit counted_descriptors[bit [39:0]];
  bit [39:0] ring_base[4];
  int unsigned ring_log2[4];
  bit [39:0] save_base[4];
  bit [16:0] save_bytes[4];  // save of the ring's current layer, 32 N W or 0
  bit [11:0] doorbell_head[4];
  bit [11:0] fetched_next[4];  // entry after the last one read
  bit in_progress[4];  // a layer of the ring was read and has not been seen to end
  bit held[4];  // a preempted context of the ring is held
  bit was_preempted[4];  // the ring's current layer has been preempted at least once
  bit seen_running[4];  // RING_STATE read RUNNING or YIELDING since the ring's last entry read
  bit read_ahead[4];  // the held entry was read again while a higher ring's layer was in progress
  string pool_rows[4];  // "max" or "avg" when the ring's layer pools across row tiles, else empty
  bit halted;
  int unsigned layer_slot[4];
  longint unsigned last_preemption;  // cycle of the last doorbell that preempted a layer
  bit fault_seen;
  bit [9:0] fault_record;

  function new(cn_tb_dram dram);
    string kinds[3] = '{"conv", "depthwise", "fc"};
    string formats[4] = '{"int8", "int4w", "e4m3", "e5m2"};
    string modes[5] = '{"high_bandwidth", "broadcast", "grouped_multicast", "interleaved_multicast", "unicast"};
    string instants[7] = '{"load", "compute", "drain", "store", "save", "restore", "idle"};
    string errors[9] = '{"fetch", "load", "store", "save", "restore", "ecc_single", "ecc_double", "watchdog",
                         "desc_invalid"};
    string contexts[3] = '{"running", "discarded", "preempted"};
    this.dram = dram;

    // POINT LIST
    foreach (kinds[k]) begin
      foreach (formats[f]) begin
        foreach (modes[m]) begin
          counts[$sformatf("layer.%s.%s.weight.%s", kinds[k], formats[f], modes[m])] = 0;
          counts[$sformatf("layer.%s.%s.iact.%s", kinds[k], formats[f], modes[m])] = 0;
        end
        counts[$sformatf("layer.%s.%s.psum.own", kinds[k], formats[f])] = 0;
        counts[$sformatf("layer.%s.%s.psum.chain", kinds[k], formats[f])] = 0;
      end
    end
    foreach (instants[i]) for (int depth = 1; depth <= 3; depth++) counts[$sformatf("preempt.%s.depth%0d", instants[i], depth)] = 0;
    foreach (errors[e]) foreach (contexts[c]) counts[$sformatf("error.%s.%s", errors[e], contexts[c])] = 0;
    for (int high = 0; high < 4; high++) for (int low = high + 1; low < 4; low++) counts[$sformatf("priority.ring%0d_over_ring%0d", high, low)] = 0;
    for (int average = 0; average < 2; average++)
      for (int window = 2; window <= 3; window++)
        for (int stride = 1; stride <= 3; stride++)
          counts[$sformatf("pool.%s.%0dx%0d.stride%0d", pick(average != 0, "avg", "max"), window, window, stride)] = 0;
    counts["resume.pool_rows.max"] = 0;
    counts["resume.pool_rows.avg"] = 0;
    reset_seen();
  endfunction

  // A conditional operator on string literals pads the shorter one, so choices go through here.
  function automatic string pick(input bit condition, input string chosen, input string other);
    return condition ? chosen : other;
  endfunction

  function automatic void hit(input string point);
    if (counts.exists(point)) counts[point]++;
    else counts[point] = 1;
  endfunction

  function automatic void reset_seen();
    foreach (ring_base[r]) begin
      ring_base[r] = '0;
      ring_log2[r] = 0;
      save_base[r] = '0;
      save_bytes[r] = '0;
      doorbell_head[r] = '0;
      fetched_next[r] = '0;
      in_progress[r] = 1'b0;
      held[r] = 1'b0;
      was_preempted[r] = 1'b0;
      seen_running[r] = 1'b0;
      read_ahead[r] = 1'b0;
      pool_rows[r] = "";
      layer_slot[r] = 0;
    end
    last_preemption = 0;
    halted = 1'b0;
    fault_seen = 1'b0;
    fault_record = '0;
  endfunction

  function automatic void report();
    foreach (counts[point]) $display("cover %s %0d", point, counts[point]);
  endfunction

  // ==========================================================================
  // MEMORY HELPERS
  // ==========================================================================
  function automatic bit [31:0] word_at(input bit [39:0] addr);
    bit [255:0] line;
    line = dram.read_line(addr);
    return line[32*addr[4:2]+:32];
  endfunction

  function automatic bit [40:0] save_bytes_end(input int unsigned ring);
    return 41'(save_base[ring]) + 41'(save_bytes[ring]);
  endfunction

  // The save holds one 32-byte psum word per writer word and node of the mask.
  function automatic bit [16:0] layer_save_bytes(input bit [39:0] desc);
    bit [31:0] writer;
    bit [31:0] counts;
    longint unsigned words;
    writer = word_at(desc + 40'(4 * 118));
    if (!writer[15]) return '0;
    counts = word_at(desc + 40'(4 * 119));
    words = 1;
    for (int level = 0; level < 4; level++) words *= longint'(counts[8*level+:8]) + 1;
    words *= $countones(word_at(desc + 40'd4)[15:8]);
    return words * 32 > 65536 ? 17'd65536 : 17'(words * 32);
  endfunction

  // Ring whose entry array holds addr, or -1.
  function automatic int entry_ring(input bit [39:0] addr);
    for (int r = 0; r < 4; r++) begin
      if (ring_base[r] != 0 && {1'b0, addr} >= 41'(ring_base[r]) &&
          {1'b0, addr} < 41'(ring_base[r]) + (41'd32 << ring_log2[r]))
        return r;
    end
    return -1;
  endfunction

  function automatic bit is_descriptor(input bit [39:0] addr);
    return counted_descriptors.exists({addr[39:9], 9'd0});
  endfunction

  // A save area is as long as the save of the layer the ring last started.
  function automatic bit in_save_area(input bit [39:0] addr);
    for (int r = 1; r < 4; r++) begin
      if (save_base[r] != 0 && {1'b0, addr} >= 41'(save_base[r]) && {1'b0, addr} < save_bytes_end(r)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int running_ring();
    for (int r = 0; r < 4; r++) if (in_progress[r]) return r;
    return -1;
  endfunction

  function automatic int unsigned held_above(input int unsigned ring);
    int unsigned count;
    count = 0;
    for (int r = ring + 1; r < 4; r++) count += held[r];
    return count;
  endfunction

  // The held context read ahead with the highest priority resumes once no layer is in progress.
  function automatic void resume_read_ahead();
    if (halted || running_ring() >= 0) return;
    for (int r = 0; r < 4; r++) begin
      if (held[r] && !read_ahead[r]) return;
      if (held[r] && read_ahead[r]) begin
        resumed(r);
        held[r] = 1'b0;
        read_ahead[r] = 1'b0;
        in_progress[r] = 1'b1;
        seen_running[r] = 1'b0;
        return;
      end
    end
  endfunction

  // A held context resumes.
  function automatic void resumed(input int unsigned ring);
    if (pool_rows[ring] != "") hit({"resume.pool_rows.", pool_rows[ring]});
  endfunction

  function automatic void layer_ended(input int unsigned ring);
    in_progress[ring] = 1'b0;
    held[ring] = 1'b0;
    read_ahead[ring] = 1'b0;
    resume_read_ahead();
  endfunction

  // ==========================================================================
  // LAYERS
  // ==========================================================================
  function automatic string route_mode(input bit [31:0] table_word);
    int sources[$];
    int groups[int][$];
    bit own;
    bit lines;
    own = 1'b1;
    for (int d = 0; d < 8; d++) begin
      if (!table_word[4*d+3]) continue;
      sources.push_back(int'(table_word[4*d+:3]));
      groups[int'(table_word[4*d+:3])].push_back(d);
      if (int'(table_word[4*d+:3]) != d) own = 1'b0;
    end
    if (sources.size() == 0) return "";
    if (own) return "high_bandwidth";
    if (groups.num() == 1 && sources.size() > 1) return "broadcast";
    if (groups.num() == sources.size()) return pick(sources.size() == 1, "unicast", "one_to_one");
    lines = 1'b1;
    foreach (groups[s]) begin
      bit same_row;
      bit same_column;
      same_row = 1'b1;
      same_column = 1'b1;
      foreach (groups[s][i]) begin
        if (groups[s][i] / 4 != groups[s][0] / 4) same_row = 1'b0;
        if (groups[s][i] % 4 != groups[s][0] % 4) same_column = 1'b0;
      end
      if (!same_row && !same_column) lines = 1'b0;
    end
    return pick(lines, "grouped_multicast", "interleaved_multicast");
  endfunction

  function automatic void count_layer(input bit [39:0] desc);
    string formats[4] = '{"int8", "int4w", "e4m3", "e5m2"};
    bit [31:0] header;
    bit [31:0] mode_word;
    string kind;
    string prefix;
    string seen[string];
    if (counted_descriptors.exists(desc)) return;
    counted_descriptors[desc] = 1'b1;
    header = word_at(desc);
    if (header[7:0] != 8'd1) return;
    mode_word = word_at(desc + 40'd4);

    // layer kind, format and plane modes
    if (!layer_kinds.exists(desc)) return;
    kind = layer_kinds[desc];
    prefix = $sformatf("layer.%s.%s", kind, formats[mode_word[1:0]]);
    for (int plane = 0; plane < 4; plane++) begin
      string mode;
      string point;
      mode = route_mode(word_at(desc + 40'(12 + 4 * plane)));
      if (mode == "") continue;
      point = $sformatf("%s.%s.%s", prefix, pick(plane < 2, "weight", "iact"), mode);
      if (!seen.exists(point)) hit(point);
      seen[point] = "";
    end
    hit({prefix, pick(route_mode(word_at(desc + 40'd28)) == "", ".psum.own", ".psum.chain")});

    // pooling
    if (mode_word[3])
      hit($sformatf("pool.%s.%0dx%0d.stride%0d", pick(mode_word[4], "avg", "max"), mode_word[5] ? 3 : 2,
                    mode_word[5] ? 3 : 2, {mode_word[26], mode_word[6]} + 1));
  endfunction

  // ==========================================================================
  // PREEMPTION
  // ==========================================================================
  // What the memory port is busy with at a doorbell, from the outstanding bursts.
  function automatic string port_instant();
    bit load;
    bit store;
    bit save;
    bit restore;
    load = 1'b0;
    store = 1'b0;
    save = 1'b0;
    restore = 1'b0;
    for (int i = 0; i < 64; i++) begin
      foreach (dram.reads[i][j]) begin
        if (in_save_area(dram.reads[i][j].addr)) restore = 1'b1;
        else if (entry_ring(dram.reads[i][j].addr) < 0 && !is_descriptor(dram.reads[i][j].addr)) load = 1'b1;
      end
    end
    foreach (dram.aw_log[k]) begin
      if (dram.aw_log[k].b_cycle != 0) continue;
      if (in_save_area(dram.aw_log[k].addr)) save = 1'b1;
      else store = 1'b1;
    end
    if (restore) return "restore";
    if (save) return "save";
    if (store) return "store";
    if (load) return "load";
    return "compute";
  endfunction

  function automatic void doorbell(input int unsigned ring, input bit [11:0] head);
    int running;
    doorbell_head[ring] = head;
    if (head == fetched_next[ring]) return;
    running = -1;
    for (int r = ring + 1; r < 4; r++) if (in_progress[r]) running = r;
    if (running >= 0) begin
      hit($sformatf("preempt.%s.depth%0d", port_instant(), held_above(ring) + 1));
      last_preemption = cycle;
    end else if (held_above(ring) > 0) begin
      hit($sformatf("preempt.idle.depth%0d", held_above(ring)));
    end
  endfunction

  // An entry read: priority pairs, layer starts and resumes, preemptions.
  function automatic void entry_read(input int unsigned ring, input bit [39:0] addr);
    bit [31:0] word0;
    bit [39:0] desc;
    int unsigned slot;
    slot = int'((addr - ring_base[ring]) >> 5);
    word0 = word_at(addr);
    for (int low = ring + 1; low < 4; low++) begin
      if (doorbell_head[low] != fetched_next[low] || held[low] || in_progress[low])
        hit($sformatf("priority.ring%0d_over_ring%0d", ring, low));
    end
    fetched_next[ring] = 12'((slot + 1) & ((1 << ring_log2[ring]) - 1));

    // A held entry read while a higher ring's layer is in progress is only read ahead.
    if (held[ring] && slot == layer_slot[ring] && running_ring() >= 0 && running_ring() < int'(ring)) begin
      read_ahead[ring] = 1'b1;
      return;
    end

    // a lower ring's layer gives way
    for (int low = ring + 1; low < 4; low++) begin
      if (in_progress[low]) begin
        in_progress[low] = 1'b0;
        held[low] = 1'b1;
        was_preempted[low] = 1'b1;
      end
    end

    if (word0[3:0] != 4'd1) begin
      in_progress[ring] = 1'b0;
      return;
    end
    desc = {word_at(addr + 40'd8)[7:0], word_at(addr + 40'd4)};
    read_ahead[ring] = 1'b0;
    if (held[ring] && slot == layer_slot[ring]) begin
      resumed(ring);
      held[ring] = 1'b0;
    end else begin
      held[ring] = 1'b0;
      was_preempted[ring] = 1'b0;
    end
    // word 1 bits 3 and 23, pooling across row tiles, and bit 4 its kind
    pool_rows[ring] = pick(word_at(desc + 40'd4)[3] && word_at(desc + 40'd4)[23],
                           pick(word_at(desc + 40'd4)[4], "avg", "max"), "");
    in_progress[ring] = 1'b1;
    seen_running[ring] = 1'b0;
    layer_slot[ring] = slot;
    save_bytes[ring] = layer_save_bytes(desc);
    if (desc[8:0] == 0) count_layer(desc);
  endfunction

  // ==========================================================================
  // EVENTS
  // ==========================================================================
  function automatic void read_issued(input bit [39:0] addr);
    int ring;
    ring = entry_ring(addr);
    if (ring >= 0) entry_read(ring, addr);
  endfunction

  function automatic string context_of(input longint unsigned issued);
    int running;
    if (last_preemption > issued) return "discarded";
    running = running_ring();
    if (running >= 0 && was_preempted[running]) return "preempted";
    return "running";
  endfunction

  // First beat of a read burst that returned an error.
  function automatic void read_error(input bit [39:0] addr, input longint unsigned issued);
    string kind;
    string where;
    int ring;
    ring = entry_ring(addr);
    if (ring >= 0 || is_descriptor(addr)) kind = "fetch";
    else if (in_save_area(addr)) kind = "restore";
    else kind = "load";
    where = context_of(issued);

    // An entry read ahead belongs to its own ring, which is the preempted one when it reads its held entry again.
    if (ring >= 0 && where != "discarded")
      where = pick(was_preempted[ring] && int'((addr - ring_base[ring]) >> 5) == layer_slot[ring], "preempted", "running");
    hit($sformatf("error.%s.%s", kind, where));
  endfunction

  // B response with an error. Writes are never discarded, so a write issued before a preemption
  // belongs to the preempted context.
  function automatic void write_error(input bit [39:0] addr, input longint unsigned issued);
    string where;
    where = context_of(issued);
    if (where == "discarded") where = "preempted";
    if (in_save_area(addr)) hit("error.save.preempted");
    else hit($sformatf("error.store.%s", where));
  endfunction

  function automatic void csr_write(input bit [11:0] addr, input bit [31:0] data);
    if (addr == REG_CTRL) begin
      halted = data[1];
      resume_read_ahead();
    end
    if (addr == REG_FAULT_INFO) fault_seen = 1'b0;
    if (addr == REG_ECC_INJECT_CTRL && data[0]) begin
      int running;
      string where;
      running = running_ring();
      if (running >= 0) where = pick(was_preempted[running], "preempted", "running");
      else if (held_above(0) > 0) where = "preempted";
      else where = "idle";
      if (data[13:8] > 6'd38) return;
      hit($sformatf("error.%s.%s", pick(data[1] && data[21:16] <= 6'd38 && data[21:16] != data[13:8], "ecc_double",
                         "ecc_single"), where));
    end
    if (addr >= REG_RING && addr < REG_RING + 12'h080) begin
      int unsigned ring;
      ring = int'(addr[6:5]);
      case (addr[4:0])
        5'h00: ring_base[ring][31:0] = {data[31:5], 5'd0};
        5'h04: ring_base[ring][39:32] = data[7:0];
        5'h08: ring_log2[ring] = data[3:0] > 4'd12 ? 12 : int'(data[3:0]);
        5'h0C: doorbell(ring, data[11:0]);
        5'h14: if (data[31]) begin
          in_progress[ring] = 1'b0;
          held[ring] = 1'b0;
        end
        5'h18: save_base[ring][31:0] = data;
        5'h1C: save_base[ring][39:32] = data[7:0];
        default: ;
      endcase
    end
  endfunction

  function automatic void csr_read(input bit [11:0] addr, input bit [31:0] data);
    // A ring reads IDLE from the read of its entry until the entry starts, so IDLE ends a layer only
    // after RUNNING was seen. TAIL past the entry ends it in any case.
    if (addr >= REG_RING && addr < REG_RING + 12'h080 && addr[4:0] == 5'h14) begin
      int unsigned ring;
      ring = int'(addr[6:5]);
      case (data[2:0])
        3'd0: if (seen_running[ring]) layer_ended(ring);
        3'd1, 3'd5: seen_running[ring] = 1'b1;
        3'd2, 3'd4: layer_ended(ring);
        3'd3: if (!in_progress[ring]) held[ring] = 1'b1;
        default: ;
      endcase
    end
    if (addr >= REG_RING && addr < REG_RING + 12'h080 && addr[4:0] == 5'h10) begin
      int unsigned ring;
      int unsigned size;
      int unsigned ahead;
      ring = int'(addr[6:5]);
      size = 1 << ring_log2[ring];
      ahead = (int'(data[11:0]) - layer_slot[ring]) & (size - 1);
      if (ahead != 0 && ahead <= size / 2) layer_ended(ring);
    end
    if (addr == REG_FAULT_INFO && data[31]) begin
      string where;
      if (fault_seen && fault_record == data[9:0]) return;
      fault_seen = 1'b1;
      fault_record = data[9:0];
      where = pick(was_preempted[data[9:8]], "preempted", "running");
      if (data[7:0] == 8'd7 || data[7:0] == 8'd8) hit({"error.watchdog.", where});
      if (data[7:0] == 8'd2) hit({"error.desc_invalid.", where});
    end
  endfunction

endclass
