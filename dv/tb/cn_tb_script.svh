// Interpreter of a case's script.txt.
class cn_tb_script;

  typedef struct {
    bit [39:0]  addr;
    bit [255:0] data;
    bit [31:0]  mask;
    int         line_no;
  } expect_t;

  // REGISTER OFFSETS
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
  localparam bit [11:0] REG_FAULT_INFO = 12'h040;
  localparam bit [11:0] REG_FAULT_DESC_LO = 12'h044;
  localparam bit [11:0] REG_FAULT_DESC_HI = 12'h048;
  localparam bit [11:0] REG_FAULT_ADDR_LO = 12'h04C;
  localparam bit [11:0] REG_FAULT_ADDR_HI = 12'h050;
  localparam bit [11:0] REG_TILES_DONE = 12'h08C;
  localparam bit [11:0] REG_RING = 12'h100;
  localparam bit [11:0] RING_STRIDE = 12'h020;
  localparam bit [11:0] RING_BASE_LO = 12'h000;
  localparam bit [11:0] RING_BASE_HI = 12'h004;
  localparam bit [11:0] RING_SIZE = 12'h008;
  localparam bit [11:0] RING_HEAD = 12'h00C;
  localparam bit [11:0] RING_TAIL = 12'h010;
  localparam bit [11:0] RING_STATE = 12'h014;
  localparam int unsigned STATE_IDLE = 0;
  localparam int unsigned STATE_RUNNING = 1;
  localparam int unsigned STATE_PREEMPTED = 3;
  localparam int unsigned STATE_FAULTED = 4;
  localparam int unsigned STATE_YIELDING = 5;

  virtual cn_tb_clock_if cvif;
  cn_tb_dram dram;
  cn_tb_host host;
  cn_tb_peer peer;
  string case_dir;
  bit [1:0] instance_id;

  bit [39:0] ring_base[4];
  int unsigned ring_log2[4];
  int unsigned host_head[4];
  longint unsigned marks[string];
  longint unsigned worst_cycles[string];  // largest window of expect_cycles and report_cycles, by label
  int unsigned order_seen[string];  // report_order calls, by label
  int unsigned order_kept[string];  // those in which the first mark came first
  expect_t expects[$];

  string where;  // "script.txt line N" of the command running
  string words[$];
  bit syntax_ok;

  function new(virtual cn_tb_clock_if cvif, cn_tb_dram dram, cn_tb_host host, cn_tb_peer peer, string case_dir,
               bit [1:0] instance_id);
    this.cvif = cvif;
    this.dram = dram;
    this.host = host;
    this.peer = peer;
    this.case_dir = case_dir;
    this.instance_id = instance_id;
    foreach (ring_base[r]) begin
      ring_base[r] = '0;
      ring_log2[r] = 0;
      host_head[r] = 0;
    end
  endfunction

  // ==========================================================================
  // ARGUMENTS
  // ==========================================================================
  function automatic bit [63:0] hex_arg(input int index);
    bit [255:0] value;
    if (index >= words.size() || !parse_hex(words[index], value) || value[255:64] != 0) begin
      syntax_ok = 1'b0;
      return '0;
    end
    return value[63:0];
  endfunction

  function automatic bit [11:0] reg_arg(input int index);
    return 12'(hex_arg(index));
  endfunction

  function automatic bit [31:0] word_arg(input int index);
    return 32'(hex_arg(index));
  endfunction

  function automatic bit [39:0] addr_arg(input int index);
    return 40'(hex_arg(index));
  endfunction

  function automatic longint unsigned dec_arg(input int index);
    longint unsigned value;
    if (index >= words.size() || !parse_dec(words[index], value)) begin
      syntax_ok = 1'b0;
      return 0;
    end
    return value;
  endfunction

  function automatic int unsigned ring_arg(input int index);
    longint unsigned value;
    value = dec_arg(index);
    if (value > 3) syntax_ok = 1'b0;
    return int'(value[1:0]);
  endfunction

  function automatic longint unsigned mark_arg(input int index);
    if (index >= words.size() || !marks.exists(words[index])) begin
      syntax_ok = 1'b0;
      return 0;
    end
    return marks[words[index]];
  endfunction

  function automatic bit [1:0] kind_arg(input int index);
    if (index < words.size() && words[index] == "slverr") return RESP_SLVERR;
    if (index < words.size() && words[index] == "decerr") return RESP_DECERR;
    syntax_ok = 1'b0;
    return RESP_OKAY;
  endfunction

  function automatic bit [11:0] ring_reg(input int unsigned ring, input bit [11:0] offset);
    return REG_RING + RING_STRIDE * 12'(ring) + offset;
  endfunction

  // ==========================================================================
  // REGISTER ACCESS
  // ==========================================================================
  task automatic reg_write(input bit [11:0] addr, input bit [31:0] data);
    bit [1:0] resp;
    host.write(addr, data, 4'hF, resp);
    check(resp == RESP_OKAY, $sformatf("%s: write %03h = %08h got BRESP %0d", where, addr, data, resp));
  endtask

  task automatic reg_read(input bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    host.read(addr, data, resp);
    if (resp != RESP_OKAY) fail($sformatf("%s: read %03h got RRESP %0d", where, addr, resp));
  endtask

  // A wait of a fixed length is a step of the script on every cycle.
  task automatic wait_cycles(input longint unsigned cycles);
    for (longint unsigned i = 0; i < cycles; i++) begin
      note_progress();
      host.next_cycle();
    end
  endtask

  // Polls a register until the masked value matches; a time-out ends the run.
  task automatic wait_reg(input bit [11:0] addr, input bit [31:0] value, input bit [31:0] mask,
                          input longint unsigned timeout);
    longint unsigned start;
    bit [31:0] data;
    start = cycle;
    data  = '0;
    forever begin
      reg_read(addr, data);
      if ((data & mask) == (value & mask)) break;
      if (cycle - start > timeout)
        abort_run($sformatf(
                  "%s: %03h = %08h, waited %0d cycles for %08h under %08h", where, addr, data, timeout, value, mask));
    end
    check(1'b1, where);
  endtask

  task automatic wait_ring(input int unsigned ring, input longint unsigned timeout);
    longint unsigned start;
    bit [31:0] tail;
    bit [31:0] state;
    start = cycle;
    forever begin
      reg_read(ring_reg(ring, RING_TAIL), tail);
      reg_read(ring_reg(ring, RING_STATE), state);
      if (tail[11:0] == 12'(host_head[ring]) && (32'(state[2:0]) == STATE_IDLE || 32'(state[2:0]) == STATE_FAULTED))
        break;
      if (cycle - start > timeout)
        abort_run($sformatf(
                  "%s: ring %0d tail %0d state %0d, waited %0d cycles for tail %0d",
                  where,
                  ring,
                  tail[11:0],
                  state[2:0],
                  timeout,
                  host_head[ring]
                  ));
    end
    check(1'b1, where);
  endtask

  // Polls RING_STATE until the ring reads PREEMPTED. It must have read
  // YIELDING on the way and never RUNNING again after it.
  task automatic wait_yield(input int unsigned ring, input longint unsigned timeout);
    longint unsigned start;
    bit [31:0] state;
    int unsigned yielding;
    int unsigned running_after;
    start = cycle;
    yielding = 0;
    running_after = 0;
    forever begin
      reg_read(ring_reg(ring, RING_STATE), state);
      if (32'(state[2:0]) == STATE_PREEMPTED) break;
      if (32'(state[2:0]) == STATE_YIELDING) yielding++;
      else if (32'(state[2:0]) == STATE_RUNNING && yielding != 0) running_after++;
      if (32'(state[2:0]) == STATE_FAULTED || cycle - start > timeout)
        abort_run($sformatf("%s: ring %0d state %0d, waited %0d cycles for PREEMPTED", where, ring, state[2:0],
                            cycle - start));
    end
    $display("yield ring %0d read YIELDING %0d times", ring, yielding);
    check(yielding != 0 && running_after == 0, $sformatf(
          "%s: ring %0d read YIELDING %0d times and RUNNING %0d times after it", where, ring, yielding, running_after));
  endtask

  task automatic do_reset(input longint unsigned cycles);
    cvif.rst_n = 1'b0;
    host.idle();
    wait_cycles(cycles);
    cvif.rst_n = 1'b1;
    foreach (host_head[r]) host_head[r] = 0;
    points.reset_seen();
  endtask

  // ==========================================================================
  // CASE FILES
  // ==========================================================================
  function automatic void load_expect(input string path);
    int fd;
    int line_no;
    string line;
    string items[$];
    bit [255:0] addr;
    bit [255:0] data;
    bit [255:0] mask;
    expect_t item;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    line_no = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no++;
      split_words(line, items);
      if (items.size() == 0) continue;
      if (items.size() != 3 || !parse_hex(
              items[0], addr
          ) || !parse_hex(
              items[1], data
          ) || !parse_hex(
              items[2], mask
          ) || addr[4:0] != 0) begin
        fail($sformatf("%s line %0d: malformed", path, line_no));
        continue;
      end
      item.addr = addr[39:0];
      item.data = data;
      item.mask = mask[31:0];
      item.line_no = line_no;
      expects.push_back(item);
    end
    $fclose(fd);
  endfunction

  function automatic void check_dram();
    foreach (expects[i]) begin
      bit [255:0] seen;
      bit same;
      seen = dram.read_line(expects[i].addr);
      same = 1'b1;
      for (int b = 0; b < 32; b++) begin
        if (expects[i].mask[b] && seen[8*b+:8] != expects[i].data[8*b+:8]) same = 1'b0;
      end
      check(same, $sformatf(
            "expect.hex line %0d at %010h mask %08h:\n  expected %064h\n  seen     %064h",
            expects[i].line_no,
            expects[i].addr,
            expects[i].mask,
            expects[i].data,
            seen
            ));
    end
  endfunction

  // First logged AR whose burst covers addr, or -1.
  function automatic int find_read(input bit [39:0] addr, input int from);
    for (int i = from; i < dram.ar_log.size(); i++) begin
      bit [40:0] first;
      first = {1'b0, dram.ar_log[i].addr};
      if ({1'b0, addr} >= first && {1'b0, addr} < first + 41'(dram.ar_log[i].beats * 32)) return i;
    end
    return -1;
  endfunction

  function automatic void note_worst(input string label, input longint unsigned cycles);
    if (!worst_cycles.exists(label) || cycles > worst_cycles[label]) worst_cycles[label] = cycles;
  endfunction

  function automatic bit overlaps(input bit [39:0] addr, input int unsigned beats, input bit [39:0] first,
                                  input bit [40:0] len);
    return {1'b0, addr} < 41'(first) + len && 41'(first) < {1'b0, addr} + 41'(beats * 32);
  endfunction

  // First AR, first R beat or first AW at or after a cycle that overlaps the range, as a cycle, or 0.
  function automatic longint unsigned first_after(input string kind, input longint unsigned start,
                                                  input bit [39:0] first, input bit [40:0] len);
    case (kind)
      "ar":
      foreach (dram.ar_log[i]) begin
        if (dram.ar_log[i].cycle >= start && overlaps(dram.ar_log[i].addr, dram.ar_log[i].beats, first, len))
          return dram.ar_log[i].cycle;
      end
      "r": begin
        longint unsigned best;
        best = 0;
        foreach (dram.ar_log[i]) begin
          longint unsigned beat;
          beat = dram.ar_log[i].first_beat;
          if (beat != 0 && beat >= start && (best == 0 || beat < best) &&
              overlaps(dram.ar_log[i].addr, dram.ar_log[i].beats, first, len))
            best = beat;
        end
        return best;
      end
      default:
      foreach (dram.aw_log[i]) begin
        if (dram.aw_log[i].cycle >= start && overlaps(dram.aw_log[i].addr, dram.aw_log[i].beats, first, len))
          return dram.aw_log[i].cycle;
      end
    endcase
    return 0;
  endfunction

  // Latest AW, B or last R beat of the bursts at or after a cycle that overlap the range, 0 when a B or R
  // beat is still open or there is none.
  function automatic longint unsigned last_after(input string kind, input longint unsigned start,
                                                 input bit [39:0] first, input bit [40:0] len);
    longint unsigned last;
    last = 0;
    if (kind == "aw") begin
      foreach (dram.aw_log[i]) begin
        if (dram.aw_log[i].cycle >= start && overlaps(dram.aw_log[i].addr, dram.aw_log[i].beats, first, len))
          last = dram.aw_log[i].cycle;
      end
    end else if (kind == "b") begin
      foreach (dram.aw_log[i]) begin
        if (dram.aw_log[i].cycle >= start && overlaps(dram.aw_log[i].addr, dram.aw_log[i].beats, first, len)) begin
          if (dram.aw_log[i].b_cycle == 0) return 0;
          if (dram.aw_log[i].b_cycle > last) last = dram.aw_log[i].b_cycle;
        end
      end
    end else begin
      foreach (dram.ar_log[i]) begin
        if (dram.ar_log[i].cycle >= start && overlaps(dram.ar_log[i].addr, dram.ar_log[i].beats, first, len)) begin
          if (dram.ar_log[i].last_beat == 0) return 0;
          if (dram.ar_log[i].last_beat > last) last = dram.ar_log[i].last_beat;
        end
      end
    end
    return last;
  endfunction

  function automatic int unsigned count_reads(input bit [39:0] first, input bit [40:0] len);
    int unsigned count;
    count = 0;
    foreach (dram.ar_log[i]) if (overlaps(dram.ar_log[i].addr, dram.ar_log[i].beats, first, len)) count++;
    return count;
  endfunction

  function automatic bit [255:0] make_entry(input string kind, input bit [39:0] a, input bit [39:0] b, input bit irq);
    bit [7:0][31:0] word;
    word = '0;
    case (kind)
      "nop":   word[0] = 32'd0;
      "layer": begin
        word[0] = 32'd1;
        word[1] = a[31:0];
        word[2] = {24'd0, a[39:32]};
      end
      "signal": begin
        word[0] = 32'd2;
        word[3] = {24'd0, b[3:0], 2'd0, a[1:0]};
      end
      "wait": begin
        word[0] = 32'd3;
        word[3] = {16'd0, b[7:0], a[3:0], 4'd0};
      end
      "fence": word[0] = 32'd4;
      "raw":   word[0] = a[31:0];
      default: syntax_ok = 1'b0;
    endcase
    word[0][8] = word[0][8] | irq;
    return word;
  endfunction

  // ==========================================================================
  // COMMANDS
  // ==========================================================================
  task automatic execute();
    bit [31:0] data;
    bit [1:0] resp;
    string command;
    command   = words[0];
    syntax_ok = 1'b1;
    case (command)

      "reg_write": begin
        bit [31:0] value;
        value = 32'(hex_arg(2));
        if (syntax_ok) reg_write(reg_arg(1), value);
      end

      "reg_write_strb": begin
        bit [31:0] value;
        bit [ 3:0] strb;
        value = 32'(hex_arg(2));
        strb  = 4'(hex_arg(3));
        if (syntax_ok) begin
          host.write(reg_arg(1), value, strb, resp);
          check(resp == RESP_OKAY, $sformatf("%s: BRESP %0d", where, resp));
        end
      end

      "reg_expect": begin
        bit [31:0] value;
        bit [31:0] mask;
        if (words.size() > 2 && words[2] == "instance") value = 32'(instance_id);
        else value = 32'(hex_arg(2));
        mask = 32'(hex_arg(3));
        if (syntax_ok) begin
          host.read(reg_arg(1), data, resp);
          check(resp == RESP_OKAY && (data & mask) == (value & mask), $sformatf(
                "%s: read %s = %08h RRESP %0d, expected %08h under %08h", where, words[1], data, resp, value, mask));
        end
      end

      "reg_write_read": begin
        bit [11:0] addr;
        bit [31:0] value;
        bit [31:0] old_value;
        bit [1:0] write_resp;
        longint unsigned write_cycle;
        longint unsigned read_cycle;
        addr = reg_arg(1);
        value = 32'(hex_arg(2));
        old_value = 32'(hex_arg(3));
        if (syntax_ok) begin
          host.write_read(addr, value, addr, data, write_resp, resp, write_cycle, read_cycle);
          check(write_resp == RESP_OKAY && resp == RESP_OKAY && data == (read_cycle < write_cycle ? old_value : value),
                $sformatf(
                "%s: read %08h accepted in cycle %0d, write %08h in cycle %0d",
                where,
                data,
                read_cycle,
                value,
                write_cycle
                ));
        end
      end

      "reg_expect_range": begin
        bit [31:0] low;
        bit [31:0] high;
        bit [31:0] mask;
        low  = 32'(hex_arg(2));
        high = 32'(hex_arg(3));
        mask = 32'(hex_arg(4));
        if (syntax_ok) begin
          host.read(reg_arg(1), data, resp);
          check(resp == RESP_OKAY && (data & mask) >= low && (data & mask) <= high, $sformatf(
                "%s: read %s = %08h RRESP %0d, expected %08h to %08h under %08h",
                where,
                words[1],
                data,
                resp,
                low,
                high,
                mask
                ));
        end
      end

      "expect_reg_stable": begin
        bit [31:0] first;
        longint unsigned cycles;
        cycles = dec_arg(2);
        if (syntax_ok) begin
          reg_read(reg_arg(1), first);
          wait_cycles(cycles);
          host.read(reg_arg(1), data, resp);
          check(resp == RESP_OKAY && data == first, $sformatf(
                "%s: %s changed from %08h to %08h", where, words[1], first, data));
        end
      end

      "reg_expect_error": begin
        if (syntax_ok) begin
          host.read(reg_arg(1), data, resp);
          check(resp == RESP_SLVERR && data == 0, $sformatf(
                "%s: read %s = %08h RRESP %0d, expected 0 with SLVERR", where, words[1], data, resp));
        end
      end

      "reg_write_error": begin
        bit [31:0] value;
        value = 32'(hex_arg(2));
        if (syntax_ok) begin
          host.write(reg_arg(1), value, 4'hF, resp);
          check(resp == RESP_SLVERR, $sformatf("%s: write %s BRESP %0d, expected SLVERR", where, words[1], resp));
        end
      end

      "ring": begin
        int unsigned ring;
        bit [39:0] base;
        longint unsigned log2;
        ring = ring_arg(1);
        base = addr_arg(2);
        log2 = dec_arg(3);
        if (syntax_ok) begin
          ring_base[ring] = {base[39:5], 5'd0};
          ring_log2[ring] = int'(log2 > 12 ? 12 : log2);
          host_head[ring] = 0;
          reg_write(ring_reg(ring, RING_BASE_LO), base[31:0]);
          reg_write(ring_reg(ring, RING_BASE_HI), {24'd0, base[39:32]});
          reg_write(ring_reg(ring, RING_SIZE), 32'(log2));
        end
      end

      "entry": begin
        int unsigned ring;
        bit [255:0] entry;
        longint unsigned irq;
        ring  = ring_arg(1);
        irq   = dec_arg(5);
        entry = make_entry(words.size() > 2 ? words[2] : "", addr_arg(3), addr_arg(4), irq[0]);
        if (syntax_ok) begin
          dram.write_line(ring_base[ring] + 40'(host_head[ring] * 32), entry, '1);
          host_head[ring] = (host_head[ring] + 1) % (1 << ring_log2[ring]);
        end
      end

      "doorbell": begin
        int unsigned ring;
        ring = ring_arg(1);
        if (syntax_ok) begin
          reg_write(ring_reg(ring, RING_HEAD), 32'(host_head[ring]));
          if (words.size() > 2) marks[words[2]] = host.write_accepted;
        end
      end

      "wait_until": begin
        longint unsigned start;
        longint unsigned cycles;
        start  = mark_arg(1);
        cycles = dec_arg(2);
        if (syntax_ok)
          while (cycle < start + cycles) begin
            note_progress();
            host.next_cycle();
          end
      end

      "wait_read_count": begin
        bit [39:0] addr;
        bit [40:0] len;
        longint unsigned count;
        longint unsigned timeout;
        longint unsigned start;
        addr = addr_arg(1);
        len = 41'(hex_arg(2));
        count = dec_arg(3);
        timeout = dec_arg(4);
        if (syntax_ok) begin
          start = cycle;
          while (64'(count_reads(addr, len)) < count) begin
            if (cycle - start > timeout)
              abort_run($sformatf("%s: %0d reads of the range, waited for %0d", where, count_reads(addr, len), count));
            host.next_cycle();
          end
          check(1'b1, where);
        end
      end

      "wait_outstanding": begin
        longint unsigned count;
        longint unsigned timeout;
        longint unsigned start;
        count   = dec_arg(1);
        timeout = dec_arg(2);
        if (syntax_ok) begin
          start = cycle;
          while (64'(dram.reads_outstanding) < count) begin
            if (cycle - start > timeout)
              abort_run($sformatf("%s: %0d reads outstanding, waited for %0d", where, dram.reads_outstanding, count));
            host.next_cycle();
          end
          check(1'b1, where);
        end
      end

      "error_in_flight": begin
        bit [39:0] addr;
        bit [40:0] len;
        bit [ 1:0] kind;
        addr = addr_arg(1);
        len  = 41'(hex_arg(2));
        kind = kind_arg(3);
        if (syntax_ok) check(dram.error_in_flight(addr, len, kind), $sformatf("%s: no read of the range in flight", where));
      end

      "wait_read_after", "wait_rdata_after", "wait_write_after": begin
        longint unsigned start;
        bit [39:0] addr;
        bit [40:0] len;
        longint unsigned timeout;
        longint unsigned found;
        string kind;
        kind = command == "wait_read_after" ? "ar" : command == "wait_rdata_after" ? "r" : "aw";
        start = mark_arg(1);
        addr = addr_arg(3);
        len = 41'(hex_arg(4));
        timeout = dec_arg(5);
        if (words.size() < 3) syntax_ok = 1'b0;
        if (syntax_ok) begin
          found = first_after(kind, start, addr, len);
          while (found == 0) begin
            if (cycle - start > timeout) abort_run($sformatf("%s: nothing in %0d cycles", where, timeout));
            host.next_cycle();
            found = first_after(kind, start, addr, len);
          end
          marks[words[2]] = found;
          check(1'b1, where);
        end
      end

      "writable": begin
        bit [39:0] addr;
        bit [40:0] len;
        addr = addr_arg(1);
        len  = 41'(hex_arg(2));
        if (syntax_ok) dram.add_writable(addr, len);
      end

      "readable": begin
        bit [39:0] addr;
        bit [40:0] len;
        addr = addr_arg(1);
        len  = 41'(hex_arg(2));
        if (syntax_ok) dram.add_readable(addr, len);
      end

      "backpressure_r": begin
        longint unsigned percent;
        percent = dec_arg(1);
        if (percent > 99) syntax_ok = 1'b0;
        if (syntax_ok) dram.r_backpressure = int'(percent);
      end

      "host_delay": begin
        longint unsigned cycles;
        cycles = dec_arg(1);
        if (cycles > 64) syntax_ok = 1'b0;
        if (syntax_ok) host.max_delay = int'(cycles);
      end

      // LO then HI, which returns the snapshot the LO read took
      "mark_reg64": begin
        bit [31:0] high;
        longint unsigned started;
        bit [11:0] offset;
        offset = reg_arg(2);
        if (words.size() < 3) syntax_ok = 1'b0;
        if (syntax_ok) begin
          started = cycle;
          reg_read(offset, data);
          marks[{words[1], ".before"}] = started;
          marks[{words[1], ".after"}] = cycle;
          reg_read(offset + 12'd4, high);
          marks[words[1]] = {high, data};
        end
      end

      "mark_count": begin
        if (words.size() < 3) syntax_ok = 1'b0;
        else
          case (words[2])
            "cycle": marks[words[1]] = cycle;
            "read_beats": marks[words[1]] = dram.read_beats;
            "read_bytes": marks[words[1]] = 32 * dram.read_beats;
            "write_beats": marks[words[1]] = dram.write_beats;
            "write_bytes": marks[words[1]] = 32 * dram.write_beats;
            "strobe_bytes": marks[words[1]] = dram.write_bytes;
            "ar": marks[words[1]] = longint'(dram.ar_log.size());
            "aw": marks[words[1]] = longint'(dram.aw_log.size());
            default: syntax_ok = 1'b0;
          endcase
      end

      "expect_delta": begin
        longint unsigned first;
        longint unsigned second;
        longint unsigned value;
        first  = mark_arg(1);
        second = mark_arg(2);
        value  = dec_arg(3);
        if (syntax_ok)
          check(second - first == value, $sformatf(
                "%s: %s - %s = %0d, expected %0d", where, words[2], words[1], second - first, value));
      end

      "expect_delta_equal": begin
        longint unsigned first;
        longint unsigned second;
        first  = mark_arg(2) - mark_arg(1);
        second = mark_arg(4) - mark_arg(3);
        if (syntax_ok)
          check(first == second, $sformatf(
                "%s: %s - %s = %0d, %s - %s = %0d", where, words[2], words[1], first, words[4], words[3], second));
      end

      // The counter was sampled somewhere inside each read, so its step lies between the read windows.
      "expect_counter_cycles": begin
        longint unsigned low;
        longint unsigned high;
        longint unsigned step;
        step = mark_arg(2) - mark_arg(1);
        if (syntax_ok) begin
          low  = marks[{words[2], ".before"}] - marks[{words[1], ".after"}];
          high = marks[{words[2], ".after"}] - marks[{words[1], ".before"}];
          $display("counter %s..%s = %0d, testbench %0d to %0d", words[1], words[2], step, low, high);
          check(step >= low && step <= high, $sformatf("%s: step %0d outside %0d to %0d", where, step, low, high));
        end
      end

      "report_cycles": begin
        longint unsigned start;
        longint unsigned stop;
        start = mark_arg(1);
        stop  = mark_arg(2);
        if (syntax_ok && stop >= start) begin
          $display("cycles %s..%s = %0d", words[1], words[2], stop - start);
          note_worst(words.size() > 3 ? words[3] : "", stop - start);
        end else begin
          syntax_ok = 1'b0;
        end
      end

      "report_worst": begin
        if (words.size() < 2 || !worst_cycles.exists(words[1])) syntax_ok = 1'b0;
        if (syntax_ok) $display("worst %s = %0d cycles", words[1], worst_cycles[words[1]]);
      end

      "wait_sem_tx": begin
        longint unsigned dest;
        longint unsigned index;
        longint unsigned count;
        longint unsigned timeout;
        longint unsigned start;
        dest = dec_arg(1);
        index = dec_arg(2);
        count = dec_arg(3);
        timeout = dec_arg(4);
        if (dest > 3 || index > 15) syntax_ok = 1'b0;
        if (syntax_ok) begin
          start = cycle;
          while (64'(peer.tx_count[dest[1:0]][index[3:0]]) < count) begin
            if (cycle - start > timeout)
              abort_run($sformatf("%s: peer saw %0d increments", where, peer.tx_count[dest[1:0]][index[3:0]]));
            host.next_cycle();
          end
          check(1'b1, where);
        end
      end

      // Every write burst into the range has its B before the first increment of (DEST, INDEX).
      "expect_sem_after_writes": begin
        longint unsigned dest;
        longint unsigned index;
        bit [39:0] addr;
        bit [40:0] len;
        longint unsigned first;
        int unsigned bursts;
        int unsigned late;
        dest = dec_arg(1);
        index = dec_arg(2);
        addr = addr_arg(3);
        len = 41'(hex_arg(4));
        if (dest > 3 || index > 15) syntax_ok = 1'b0;
        if (syntax_ok) begin
          first = 0;
          foreach (peer.receipts[i]) begin
            if (first == 0 && peer.receipts[i].dest == dest[1:0] && peer.receipts[i].index == index[3:0])
              first = peer.receipts[i].cycle;
          end
          bursts = 0;
          late   = 0;
          foreach (dram.aw_log[i]) begin
            if (overlaps(dram.aw_log[i].addr, dram.aw_log[i].beats, addr, len)) begin
              bursts++;
              if (dram.aw_log[i].b_cycle == 0 || dram.aw_log[i].b_cycle >= first) late++;
            end
          end
          check(first != 0 && bursts > 0 && late == 0, $sformatf(
                "%s: increment at cycle %0d, %0d of %0d write bursts without B before it", where, first, late, bursts));
        end
      end

      "hold_writes": begin
        cn_tb_dram::region_t region;
        region.addr = addr_arg(1);
        region.len  = 41'(hex_arg(2));
        if (syntax_ok) dram.held_writes.push_back(region);
      end

      "release_writes": dram.held_writes.delete();

      "expect_writes_pending": begin
        longint unsigned start;
        bit [39:0] addr;
        bit [40:0] len;
        int unsigned pending;
        start = mark_arg(1);
        addr  = addr_arg(2);
        len   = 41'(hex_arg(3));
        if (syntax_ok) begin
          pending = 0;
          foreach (dram.aw_log[i]) begin
            if (dram.aw_log[i].cycle <= start && dram.aw_log[i].b_cycle == 0 &&
                overlaps(dram.aw_log[i].addr, dram.aw_log[i].beats, addr, len))
              pending++;
          end
          check(pending > 0, $sformatf("%s: no write burst of the range from before %s awaits B", where, words[1]));
        end
      end

      "mark_last_aw", "mark_last_b", "mark_last_rdata": begin
        longint unsigned start;
        bit [39:0] addr;
        bit [40:0] len;
        longint unsigned last;
        start = mark_arg(2);
        addr = addr_arg(3);
        len = 41'(hex_arg(4));
        if (syntax_ok) begin
          last = last_after(command == "mark_last_aw" ? "aw" : command == "mark_last_b" ? "b" : "r", start, addr,
                            len);
          check(last != 0, $sformatf("%s: a burst of the range after %s is still open, or there is none", where,
                                     words[2]));
          marks[words[1]] = last;
        end
      end

      "report_order": begin
        longint unsigned first;
        longint unsigned second;
        first  = mark_arg(1);
        second = mark_arg(2);
        if (words.size() < 4) syntax_ok = 1'b0;
        if (syntax_ok) begin
          if (!order_seen.exists(words[3])) begin
            order_seen[words[3]] = 0;
            order_kept[words[3]] = 0;
          end
          order_seen[words[3]]++;
          if (first < second) order_kept[words[3]]++;
          $display("order %s %s %s by %0d cycles", words[1], first < second ? "before" : "not before", words[2],
                   first < second ? second - first : first - second);
        end
      end

      "report_mark": begin
        longint unsigned value;
        longint unsigned limit;
        value = mark_arg(1);
        limit = words.size() > 2 ? dec_arg(2) : 0;
        if (syntax_ok) begin
          $display("mark %s = %0d", words[1], value);
          if (words.size() > 2) check(value <= limit, $sformatf("%s: %s = %0d above %0d", where, words[1], value, limit));
        end
      end

      "expect_psum_credit_out": begin
        bit [7:0] mask;
        mask = 8'(hex_arg(1));
        if (syntax_ok) begin
          check(cvif.psum_credit_known === 1'b1, $sformatf("%s: this build has no psum checker flags", where));
          for (int n = 0; n < 8; n++) begin
            if (mask[n] && cvif.psum_credit_known === 1'b1)
              check(cvif.psum_credit_out[n] === 1'b1, $sformatf(
                    "%s: the psum source of node %0d never ran out of credits", where, n));
          end
        end
      end

      "expect_order_count": begin
        longint unsigned minimum;
        minimum = dec_arg(2);
        if (words.size() < 2 || !order_seen.exists(words[1])) syntax_ok = 1'b0;
        if (syntax_ok) begin
          $display("order %s held in %0d of %0d", words[1], order_kept[words[1]], order_seen[words[1]]);
          check(64'(order_kept[words[1]]) >= minimum, $sformatf("%s: below %0d", where, minimum));
        end
      end

      "wait_ring": begin
        int unsigned ring;
        longint unsigned timeout;
        ring = ring_arg(1);
        timeout = dec_arg(2);
        if (syntax_ok) wait_ring(ring, timeout);
      end

      "wait_yield": begin
        int unsigned ring;
        longint unsigned timeout;
        ring = ring_arg(1);
        timeout = dec_arg(2);
        if (syntax_ok) wait_yield(ring, timeout);
      end

      "wait_ring_state": begin
        int unsigned ring;
        longint unsigned state;
        longint unsigned timeout;
        ring = ring_arg(1);
        state = dec_arg(2);
        timeout = dec_arg(3);
        if (syntax_ok) wait_reg(ring_reg(ring, RING_STATE), 32'(state), 32'h7, timeout);
      end

      "wait_reg": begin
        bit [31:0] value;
        bit [31:0] mask;
        longint unsigned timeout;
        value = 32'(hex_arg(2));
        mask = 32'(hex_arg(3));
        timeout = dec_arg(4);
        if (syntax_ok) wait_reg(reg_arg(1), value, mask, timeout);
      end

      "wait_idle": begin
        longint unsigned timeout;
        timeout = dec_arg(1);
        if (syntax_ok) wait_reg(REG_STATUS, 32'h1, 32'h1, timeout);
      end

      "wait_irq": begin
        longint unsigned timeout;
        longint unsigned start;
        timeout = dec_arg(1);
        if (syntax_ok) begin
          start = cycle;
          while (host.vif.irq !== 1'b1) begin
            if (cycle - start > timeout) abort_run($sformatf("%s: irq low for %0d cycles", where, timeout));
            host.next_cycle();
          end
          check(1'b1, where);
        end
      end

      "service_irq": begin
        bit [31:0] value;
        bit [31:0] mask;
        longint unsigned timeout;
        longint unsigned start;
        value = 32'(hex_arg(1));
        mask = 32'(hex_arg(2));
        timeout = dec_arg(3);
        if (syntax_ok) begin
          start = cycle;
          while (host.vif.irq !== 1'b1) begin
            if (cycle - start > timeout) abort_run($sformatf("%s: irq low for %0d cycles", where, timeout));
            host.next_cycle();
          end
          host.read(REG_IRQ_STATUS, data, resp);
          check(resp == RESP_OKAY && (data & mask) == (value & mask), $sformatf(
                "%s: IRQ_STATUS %08h, expected %08h under %08h", where, data, value, mask));
          reg_write(REG_IRQ_STATUS, data);
        end
      end

      "expect_irq": begin
        longint unsigned level;
        level = dec_arg(1);
        if (syntax_ok) check(host.vif.irq === level[0], $sformatf("%s: irq is %b", where, host.vif.irq));
      end

      "wait": begin
        longint unsigned cycles;
        cycles = dec_arg(1);
        if (syntax_ok) wait_cycles(cycles);
      end

      "expect_ring_state": begin
        int unsigned ring;
        longint unsigned state;
        ring  = ring_arg(1);
        state = dec_arg(2);
        if (syntax_ok) begin
          host.read(ring_reg(ring, RING_STATE), data, resp);
          check(resp == RESP_OKAY && 64'(data[2:0]) == state, $sformatf(
                "%s: ring %0d state %0d, expected %0d", where, ring, data[2:0], state));
        end
      end

      "expect_fault": begin
        bit [7:0] code;
        int unsigned ring;
        code = 8'(dec_arg(1));
        ring = ring_arg(2);
        if (syntax_ok) begin
          host.read(REG_FAULT_INFO, data, resp);
          check(resp == RESP_OKAY && data[31] && data[7:0] == code && data[9:8] == 2'(ring), $sformatf(
                "%s: FAULT_INFO %08h, expected valid, code %0d, ring %0d", where, data, code, ring));
          reg_write(REG_FAULT_INFO, 32'd0);
        end
      end

      "expect_fault_addr": begin
        bit [39:0] desc;
        bit [39:0] addr;
        bit [31:0] desc_lo;
        bit [31:0] desc_hi;
        bit [31:0] addr_lo;
        bit [31:0] addr_hi;
        desc = addr_arg(1);
        addr = addr_arg(2);
        if (syntax_ok) begin
          reg_read(REG_FAULT_DESC_LO, desc_lo);
          reg_read(REG_FAULT_DESC_HI, desc_hi);
          reg_read(REG_FAULT_ADDR_LO, addr_lo);
          reg_read(REG_FAULT_ADDR_HI, addr_hi);
          check({desc_hi[7:0], desc_lo} == desc && {addr_hi[7:0], addr_lo} == addr, $sformatf(
                "%s: fault descriptor %02h%08h address %02h%08h, expected %010h %010h",
                where,
                desc_hi[7:0],
                desc_lo,
                addr_hi[7:0],
                addr_lo,
                desc,
                addr
                ));
        end
      end

      "clear_ring": begin
        int unsigned ring;
        ring = ring_arg(1);
        if (syntax_ok) reg_write(ring_reg(ring, RING_STATE), 32'h8000_0000);
      end

      "read_error", "write_error": begin
        bit [39:0] addr;
        bit [40:0] len;
        bit [ 1:0] kind;
        addr = addr_arg(1);
        len  = 41'(hex_arg(2));
        kind = kind_arg(3);
        if (syntax_ok) dram.add_error(command == "read_error", addr, len, kind);
      end

      "read_error_beat": begin
        bit [39:0] addr;
        bit [40:0] len;
        bit [ 1:0] kind;
        addr = addr_arg(1);
        len  = 41'(hex_arg(2));
        kind = kind_arg(3);
        if (syntax_ok) dram.add_beat_error(addr, len, kind);
      end

      "clear_errors": dram.clear_errors();

      "latency": begin
        longint unsigned low;
        longint unsigned high;
        low  = dec_arg(1);
        high = dec_arg(2);
        if (low > high) syntax_ok = 1'b0;
        if (syntax_ok) begin
          dram.latency_min = int'(low);
          dram.latency_max = int'(high);
        end
      end

      "backpressure": begin
        longint unsigned percent;
        percent = dec_arg(1);
        if (percent > 99) syntax_ok = 1'b0;
        if (syntax_ok) dram.backpressure = int'(percent);
      end

      "check_dram": check_dram();

      "layer_kind": begin
        if (words.size() != 3) syntax_ok = 1'b0;
        else points.layer_kinds[addr_arg(1)] = words[2];
      end

      "mark": begin
        if (words.size() < 2) syntax_ok = 1'b0;
        else marks[words[1]] = cycle;
      end

      // The tile ended between the AR handshakes of the last two reads, NAME.before and NAME.
      "wait_tile": begin
        longint unsigned timeout;
        longint unsigned start;
        longint unsigned previous;
        bit [31:0] tiles;
        timeout = dec_arg(2);
        if (words.size() < 3) syntax_ok = 1'b0;
        if (syntax_ok) begin
          start = cycle;
          reg_read(REG_TILES_DONE, tiles);
          data = tiles;
          previous = host.read_accepted;
          while (data == tiles) begin
            if (cycle - start > timeout) abort_run($sformatf("%s: TILES_DONE stayed %0d", where, tiles));
            previous = host.read_accepted;
            reg_read(REG_TILES_DONE, data);
          end
          marks[{words[1], ".before"}] = previous;
          marks[words[1]] = host.read_accepted;
          check(data == tiles + 1, $sformatf("%s: TILES_DONE went from %0d to %0d", where, tiles, data));
        end
      end

      // a register value kept as a mark, for windows counted by the design
      "mark_reg": begin
        if (words.size() < 3) syntax_ok = 1'b0;
        if (syntax_ok) begin
          host.read(reg_arg(2), data, resp);
          check(resp == RESP_OKAY, $sformatf("%s: read %s RRESP %0d", where, words[2], resp));
          marks[words[1]] = longint'(data);
        end
      end

      "report_util": begin
        longint unsigned start;
        longint unsigned stop;
        longint unsigned macs;
        longint unsigned unit_count;
        real percent;
        start = mark_arg(1);
        stop = mark_arg(2);
        macs = dec_arg(3);
        unit_count = dec_arg(4);
        if (syntax_ok && stop > start && unit_count > 0) begin
          percent = 100.0 * real'(macs) / (real'(unit_count) * real'(stop - start));
          $display("util %s..%s = %0.1f%% (%0d cycles)", words[1], words[2], percent, stop - start);
          if (words.size() > 5) check(percent >= real'(dec_arg(5)), $sformatf("%s: below target", where));
        end else begin
          syntax_ok = 1'b0;
        end
      end

      "report_bound": begin
        longint unsigned start;
        longint unsigned stop;
        longint unsigned bytes;
        real percent;
        start = mark_arg(1);
        stop  = mark_arg(2);
        bytes = dec_arg(3);
        if (syntax_ok && stop > start) begin
          percent = 100.0 * real'(bytes) / 32.0 / real'(stop - start);
          $display("bound %s..%s = %0.1f%% (%0d bytes, %0d cycles)", words[1], words[2], percent, bytes, stop - start);
          if (words.size() > 4) check(percent >= real'(dec_arg(4)), $sformatf("%s: below target", where));
        end else begin
          syntax_ok = 1'b0;
        end
      end

      "expect_cycles": begin
        longint unsigned start;
        longint unsigned stop;
        longint unsigned limit;
        start = mark_arg(1);
        stop  = mark_arg(2);
        limit = dec_arg(3);
        if (syntax_ok) begin
          $display("cycles %s..%s = %0d", words[1], words[2], stop - start);
          note_worst(words.size() > 4 ? words[4] : "", stop - start);
          check(stop >= start && stop - start <= limit, $sformatf("%s: %0d cycles", where, stop - start));
        end
      end

      "wait_read": begin
        bit [39:0] addr;
        longint unsigned timeout;
        longint unsigned start;
        int found;
        addr = addr_arg(2);
        timeout = dec_arg(3);
        if (syntax_ok) begin
          start = cycle;
          found = find_read(addr, 0);
          while (found < 0) begin
            if (cycle - start > timeout) abort_run($sformatf("%s: no read of %010h", where, addr));
            host.next_cycle();
            found = find_read(addr, 0);
          end
          marks[words[1]] = dram.ar_log[found].cycle;
          check(1'b1, where);
        end
      end

      "expect_read_before": begin
        int first;
        int second;
        first  = find_read(addr_arg(1), 0);
        second = find_read(addr_arg(2), 0);
        if (syntax_ok)
          check(first >= 0 && second >= 0 && first < second, $sformatf(
                "%s: read of %s at log position %0d, read of %s at %0d", where, words[1], first, words[2], second));
      end

      "reset": begin
        longint unsigned cycles;
        cycles = dec_arg(1);
        if (cycles == 0) syntax_ok = 1'b0;
        if (syntax_ok) do_reset(cycles);
      end

      "sem_send": begin
        longint unsigned src;
        longint unsigned index;
        longint unsigned count;
        src   = dec_arg(1);
        index = dec_arg(2);
        count = words.size() > 3 ? dec_arg(3) : 1;
        if (src > 3 || index > 15) syntax_ok = 1'b0;
        if (syntax_ok) for (longint unsigned i = 0; i < count; i++) peer.send(src[1:0], index[3:0]);
      end

      "wait_sem_sent": begin
        longint unsigned timeout;
        longint unsigned start;
        timeout = dec_arg(1);
        if (syntax_ok) begin
          start = cycle;
          while (peer.sends.size() > 0) begin
            if (cycle - start > timeout)
              abort_run($sformatf("%s: %0d increments not accepted", where, peer.sends.size()));
            host.next_cycle();
          end
          check(1'b1, where);
        end
      end

      "expect_sem_tx": begin
        longint unsigned dest;
        longint unsigned index;
        longint unsigned count;
        dest  = dec_arg(1);
        index = dec_arg(2);
        count = dec_arg(3);
        if (dest > 3 || index > 15) syntax_ok = 1'b0;
        if (syntax_ok)
          check(64'(peer.tx_count[dest[1:0]][index[3:0]]) == count, $sformatf(
                "%s: peer saw %0d increments", where, peer.tx_count[dest[1:0]][index[3:0]]));
      end

      default: syntax_ok = 1'b0;
    endcase
    if (!syntax_ok) fail($sformatf("%s: cannot run '%s'", where, command));
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  task automatic run();
    int fd;
    int line_no;
    string line;
    dram.load_hex({case_dir, "/dram.hex"});
    dram.load_regions({case_dir, "/writable.txt"}, 1'b0);
    dram.load_regions({case_dir, "/readable.txt"}, 1'b1);
    load_expect({case_dir, "/expect.hex"});
    fd = $fopen({case_dir, "/script.txt"}, "r");
    host.next_cycle();
    do_reset(16);
    if (fd == 0) abort_run($sformatf("no script.txt in '%s'", case_dir));
    line_no = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no++;
      split_words(line, words);
      if (words.size() == 0) continue;
      where = $sformatf("script.txt line %0d (%s)", line_no, words[0]);
      note_progress();
      execute();
    end
    $fclose(fd);
    finish_run();
  endtask

endclass
