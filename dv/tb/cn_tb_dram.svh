// AXI4 slave memory with random latency, reordering and error injection.
class cn_tb_dram;

  typedef struct {
    bit [5:0]        id;
    bit [39:0]       addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
    bit [1:0]        resp;
    bit              error_seen;  // a beat has returned an error
    int              log_index;
  } read_t;

  typedef struct {
    bit [39:0]   addr;
    int unsigned beats;
    int          log_index;
  } write_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0]  strb;
    bit         last;
  } wbeat_t;

  typedef struct {
    bit [1:0]        resp;
    longint unsigned due;
    int              log_index;
  } bresp_t;

  typedef struct {
    bit [39:0] addr;
    bit [40:0] len;
    bit [1:0]  resp;
  } error_range_t;

  typedef struct {
    longint unsigned cycle;
    bit [5:0]        id;
    bit [39:0]       addr;
    int unsigned     beats;
    longint unsigned first_beat;  // cycle of the first R beat, 0 before it
    longint unsigned last_beat;   // cycle of the last R beat, 0 before it
  } ar_record_t;

  typedef struct {
    longint unsigned cycle;
    bit [39:0]       addr;
    int unsigned     beats;
    longint unsigned b_cycle;  // 0 until the B handshake
  } aw_record_t;

  typedef struct {
    bit [39:0] addr;
    bit [40:0] len;
  } region_t;

  virtual cn_tb_axi_if vif;

  // STORAGE
  bit [255:0] mem[bit [34:0]];  // one 32-byte line per key

  // SETTINGS
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned backpressure;  // percent of cycles a ready or valid is held low
  int r_backpressure;  // R channel alone, -1 follows backpressure
  error_range_t read_errors[$];
  error_range_t write_errors[$];
  error_range_t beat_errors[$];  // only the beats of a read burst inside one of these fail
  region_t writable[$];
  region_t readable[$];
  region_t held_writes[$];  // B of a burst overlapping one of these waits, and every later B with it

  // OUTSTANDING TRAFFIC
  read_t reads[64][$];  // per ID, oldest first
  int unsigned reads_outstanding;
  write_t writes[$];
  wbeat_t wbeats[$];
  bresp_t bresps[$];
  int unsigned writes_outstanding;
  ar_record_t ar_log[$];
  aw_record_t aw_log[$];
  longint unsigned read_beats;
  longint unsigned write_beats;
  longint unsigned write_bytes;  // bytes with their strobe set
  int unsigned stray_writes;
  int unsigned stray_reads;

  // DRIVEN VALUES
  bit ar_ready;
  bit aw_ready;
  bit w_ready;
  bit r_valid;
  bit [5:0] r_id;
  bit [255:0] r_data;
  bit [1:0] r_resp;
  bit r_last;
  bit b_valid;
  bit [1:0] b_resp;

  function new(virtual cn_tb_axi_if vif);
    this.vif = vif;
    latency_min = 100;
    latency_max = 400;
    backpressure = 10;
    r_backpressure = -1;
    abandon();
  endfunction

  // ==========================================================================
  // BACKDOOR
  // ==========================================================================
  function automatic bit [255:0] read_line(input bit [39:0] addr);
    bit [34:0] key;
    key = addr[39:5];
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function automatic void write_line(input bit [39:0] addr, input bit [255:0] data, input bit [31:0] strb);
    bit [255:0] line;
    line = read_line(addr);
    for (int i = 0; i < 32; i++) begin
      if (strb[i]) line[8*i+:8] = data[8*i+:8];
    end
    mem[addr[39:5]] = line;
  endfunction

  function automatic bit [7:0] read_byte(input bit [39:0] addr);
    bit [255:0] line;
    line = read_line(addr);
    return line[8*addr[4:0]+:8];
  endfunction

  // Lines "ADDR DATA" with ADDR 32-byte aligned; a missing file leaves DRAM empty.
  function automatic void load_hex(input string path);
    int fd;
    int line_no;
    string line;
    string words[$];
    bit [255:0] addr;
    bit [255:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    line_no = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no++;
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 2 || !parse_hex(words[0], addr) || !parse_hex(words[1], data) || addr[4:0] != 0) begin
        fail($sformatf("%s line %0d: malformed", path, line_no));
        continue;
      end
      mem[addr[39:5]] = data;
    end
    $fclose(fd);
  endfunction

  // ==========================================================================
  // ERROR RANGES
  // ==========================================================================
  function automatic bit [1:0] error_for(ref error_range_t ranges[$], input bit [39:0] addr, input int unsigned bytes);
    bit [40:0] first;
    bit [40:0] last;
    first = {1'b0, addr};
    last  = first + 41'(bytes);
    foreach (ranges[i]) begin
      if (first < 41'(ranges[i].addr) + ranges[i].len && 41'(ranges[i].addr) < last) return ranges[i].resp;
    end
    return RESP_OKAY;
  endfunction

  function automatic void add_error(input bit is_read, input bit [39:0] addr, input bit [40:0] len,
                                    input bit [1:0] resp);
    error_range_t range;
    range.addr = addr;
    range.len  = len;
    range.resp = resp;
    if (is_read) read_errors.push_back(range);
    else write_errors.push_back(range);
  endfunction

  function automatic void add_beat_error(input bit [39:0] addr, input bit [40:0] len, input bit [1:0] resp);
    error_range_t range;
    range.addr = addr;
    range.len  = len;
    range.resp = resp;
    beat_errors.push_back(range);
  endfunction

  function automatic void clear_errors();
    read_errors.delete();
    write_errors.delete();
    beat_errors.delete();
  endfunction

  // Gives the youngest outstanding read that overlaps the range the response kind.
  function automatic bit error_in_flight(input bit [39:0] addr, input bit [40:0] len, input bit [1:0] resp);
    int best_id;
    int best_slot;
    int best_log;
    best_id = -1;
    best_slot = -1;
    best_log = -1;
    for (int i = 0; i < 64; i++) begin
      for (int j = 0; j < reads[i].size(); j++) begin
        bit [40:0] first;
        first = {1'b0, reads[i][j].addr};
        if (first < 41'(addr) + len && 41'(addr) < first + 41'(reads[i][j].beats * 32) && reads[i][j].sent == 0 &&
            reads[i][j].log_index > best_log) begin
          best_id = i;
          best_slot = j;
          best_log = reads[i][j].log_index;
        end
      end
    end
    if (best_id < 0) return 1'b0;
    reads[best_id][best_slot].resp = resp;
    return 1'b1;
  endfunction

  // ==========================================================================
  // WRITABLE AND READABLE REGIONS
  // ==========================================================================
  function automatic void add_writable(input bit [39:0] addr, input bit [40:0] len);
    region_t region;
    region.addr = addr;
    region.len  = len;
    writable.push_back(region);
  endfunction

  function automatic void add_readable(input bit [39:0] addr, input bit [40:0] len);
    region_t region;
    region.addr = addr;
    region.len  = len;
    readable.push_back(region);
  endfunction

  // A read moves whole 32-byte blocks, so a block is readable when any of its bytes lies in a region.
  function automatic bit is_readable(input bit [39:0] block_addr);
    foreach (readable[i]) begin
      if ({1'b0, block_addr} + 41'd32 > 41'(readable[i].addr) &&
          {1'b0, block_addr} < 41'(readable[i].addr) + readable[i].len)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit is_writable(input bit [39:0] addr);
    foreach (writable[i]) begin
      if ({1'b0, addr} >= 41'(writable[i].addr) && {1'b0, addr} < 41'(writable[i].addr) + writable[i].len) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Lines "ADDR LEN" in hex; a case without the file may write (or read) nowhere.
  function automatic void load_regions(input string path, input bit for_reads);
    int fd;
    int line_no;
    string line;
    string words[$];
    bit [255:0] addr;
    bit [255:0] len;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    line_no = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no++;
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 2 || !parse_hex(words[0], addr) || !parse_hex(words[1], len)) begin
        fail($sformatf("%s line %0d: malformed", path, line_no));
        continue;
      end
      if (for_reads) add_readable(addr[39:0], len[40:0]);
      else add_writable(addr[39:0], len[40:0]);
    end
    $fclose(fd);
  endfunction

  // ==========================================================================
  // CHANNEL HELPERS
  // ==========================================================================
  function automatic bit stall();
    return backpressure != 0 && $urandom_range(99, 0) < backpressure;
  endfunction

  function automatic bit stall_r();
    if (r_backpressure < 0) return stall();
    return r_backpressure != 0 && $urandom_range(99, 0) < r_backpressure;
  endfunction

  function automatic longint unsigned due_cycle();
    return cycle + longint'($urandom_range(latency_max, latency_min));
  endfunction

  function automatic void check_burst(input string channel, input bit [39:0] addr, input bit [7:0] len,
                                      input bit [2:0] size, input bit [1:0] burst);
    string problems;
    problems = "";
    if (burst != 2'd1) problems = {problems, " burst not INCR"};
    if (size != 3'd5) problems = {problems, " size not 32 bytes"};
    if (len > 8'd7) problems = {problems, " more than 8 beats"};
    if (addr[4:0] != 0) problems = {problems, " start not 32-byte aligned"};
    if (13'(addr[11:0]) + 13'((int'(len) + 1) * 32) > 13'd4096) problems = {problems, " crosses 4 KiB"};
    check(problems.len() == 0, $sformatf("%s addr %010h len %0d:%s", channel, addr, len, problems));
  endfunction

  // Abandons every transaction, as ARESETn does at both ends of the link.
  function automatic void abandon();
    foreach (reads[i]) reads[i].delete();
    reads_outstanding = 0;
    writes.delete();
    wbeats.delete();
    bresps.delete();
    writes_outstanding = 0;
    ar_log.delete();
    aw_log.delete();
    held_writes.delete();
    ar_ready = 1'b0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    r_valid = 1'b0;
    r_id = '0;
    r_data = '0;
    r_resp = '0;
    r_last = 1'b0;
    b_valid = 1'b0;
    b_resp = '0;
  endfunction

  // ==========================================================================
  // READ CHANNELS
  // ==========================================================================
  function automatic void accept_ar();
    read_t request;
    ar_record_t record;
    if (!(vif.ar_valid && vif.ar_ready)) return;
    check_burst("AR", vif.ar_addr, vif.ar_len, vif.ar_size, vif.ar_burst);
    check(reads_outstanding < 64, $sformatf("AR id %0d: more than 64 reads outstanding", vif.ar_id));
    request.id = vif.ar_id;
    request.addr = vif.ar_addr;
    request.beats = int'(vif.ar_len) + 1;
    request.sent = 0;
    request.due = due_cycle();
    request.resp = error_for(read_errors, vif.ar_addr, request.beats * 32);
    request.error_seen = 1'b0;
    request.log_index = ar_log.size();
    for (int i = 0; i < request.beats; i++) begin
      if (!is_readable(vif.ar_addr + 40'(32 * i))) begin
        stray_reads++;
        fail($sformatf("AR addr %010h len %0d: block %010h lies outside every readable region", vif.ar_addr,
                       vif.ar_len, vif.ar_addr + 40'(32 * i)));
        break;
      end
    end
    reads[vif.ar_id].push_back(request);
    reads_outstanding++;
    record.cycle = cycle;
    record.id = vif.ar_id;
    record.addr = vif.ar_addr;
    record.beats = request.beats;
    record.first_beat = 0;
    record.last_beat = 0;
    ar_log.push_back(record);
    points.read_issued(vif.ar_addr);
  endfunction

  function automatic void retire_r();
    if (!(vif.r_valid && vif.r_ready)) return;
    read_beats++;
    if (r_resp != RESP_OKAY && !reads[r_id][0].error_seen) begin
      points.read_error(reads[r_id][0].addr, ar_log[reads[r_id][0].log_index].cycle);
      reads[r_id][0].error_seen = 1'b1;
    end
    if (reads[r_id][0].sent == 0) ar_log[reads[r_id][0].log_index].first_beat = cycle;
    reads[r_id][0].sent++;
    if (reads[r_id][0].sent == reads[r_id][0].beats) begin
      ar_log[reads[r_id][0].log_index].last_beat = cycle;
      void'(reads[r_id].pop_front());
      reads_outstanding--;
    end
    r_valid = 1'b0;
  endfunction

  // Picks a random ID whose oldest read is due, so IDs interleave beat by beat.
  function automatic void plan_r();
    bit [5:0] ready_ids[$];
    bit [5:0] id;
    read_t request;
    if (r_valid) return;
    if (reads_outstanding == 0 || stall_r()) return;
    for (int i = 0; i < 64; i++) begin
      if (reads[i].size() > 0 && reads[i][0].due <= cycle) ready_ids.push_back(6'(i));
    end
    if (ready_ids.size() == 0) return;
    id = ready_ids[$urandom_range(ready_ids.size()-1, 0)];
    request = reads[id][0];
    r_valid = 1'b1;
    r_id = id;
    r_data = read_line(request.addr + 40'(request.sent * 32));
    r_resp = request.resp;
    if (r_resp == RESP_OKAY) r_resp = error_for(beat_errors, request.addr + 40'(request.sent * 32), 32);
    r_last = request.sent + 1 == request.beats;
  endfunction

  // ==========================================================================
  // WRITE CHANNELS
  // ==========================================================================
  function automatic void accept_aw();
    write_t request;
    aw_record_t record;
    if (!(vif.aw_valid && vif.aw_ready)) return;
    check_burst("AW", vif.aw_addr, vif.aw_len, vif.aw_size, vif.aw_burst);
    check(vif.aw_id == 6'd0, $sformatf("AW addr %010h: AWID %0d is not 0", vif.aw_addr, vif.aw_id));
    check(writes_outstanding < 64, $sformatf("AW addr %010h: more than 64 writes await B", vif.aw_addr));
    request.addr = vif.aw_addr;
    request.beats = int'(vif.aw_len) + 1;
    request.log_index = aw_log.size();
    writes.push_back(request);
    record.cycle = cycle;
    record.addr = vif.aw_addr;
    record.beats = request.beats;
    record.b_cycle = 0;
    aw_log.push_back(record);
    writes_outstanding++;
  endfunction

  function automatic void accept_w();
    wbeat_t beat;
    if (!(vif.w_valid && vif.w_ready)) return;
    beat.data = vif.w_data;
    beat.strb = vif.w_strb;
    beat.last = vif.w_last;
    wbeats.push_back(beat);
    write_beats++;
  endfunction

  // Pairs each AW with its W beats in order; W may run ahead of AW.
  function automatic void complete_writes();
    while (writes.size() > 0) begin
      write_t request;
      int unsigned take;
      int last_at;
      bit [1:0] resp;
      bit lasts_ok;
      int stray_at;
      bresp_t response;
      request = writes[0];
      last_at = -1;
      foreach (wbeats[i]) begin
        if (wbeats[i].last) begin
          last_at = i;
          break;
        end
      end
      if (wbeats.size() >= request.beats) take = request.beats;
      else if (last_at >= 0) take = last_at + 1;
      else break;
      lasts_ok = take == request.beats;
      for (int i = 0; i < take; i++) begin
        if (wbeats[i].last != (i == take - 1)) lasts_ok = 1'b0;
      end
      check(lasts_ok, $sformatf(
            "W burst at %010h: %0d beats expected, WLAST after beat %0d", request.addr, request.beats, last_at + 1));
      resp = error_for(write_errors, request.addr, request.beats * 32);
      stray_at = -1;
      for (int i = 0; i < take; i++) begin
        wbeat_t beat;
        beat = wbeats.pop_front();
        for (int b = 0; b < 32; b++) begin
          if (beat.strb[b]) begin
            write_bytes++;
            if (stray_at < 0 && !is_writable(request.addr + 40'(i * 32 + b))) stray_at = i * 32 + b;
          end
        end
        if (resp == RESP_OKAY) write_line(request.addr + 40'(i * 32), beat.data, beat.strb);
      end
      if (stray_at >= 0) begin
        stray_writes++;
        fail($sformatf("AW addr %010h len %0d: byte %010h lies outside every writable region", request.addr,
                       request.beats - 1, request.addr + 40'(stray_at)));
      end
      void'(writes.pop_front());
      response.resp = resp;
      response.due = due_cycle();
      response.log_index = request.log_index;
      bresps.push_back(response);
    end
  endfunction

  function automatic void retire_b();
    if (!(vif.b_valid && vif.b_ready)) return;
    aw_log[bresps[0].log_index].b_cycle = cycle;
    if (bresps[0].resp != RESP_OKAY)
      points.write_error(aw_log[bresps[0].log_index].addr, aw_log[bresps[0].log_index].cycle);
    void'(bresps.pop_front());
    writes_outstanding--;
    b_valid = 1'b0;
  endfunction

  function automatic bit is_held(input int log_index);
    foreach (held_writes[i]) begin
      bit [40:0] first;
      first = {1'b0, aw_log[log_index].addr};
      if (first < 41'(held_writes[i].addr) + held_writes[i].len &&
          41'(held_writes[i].addr) < first + 41'(aw_log[log_index].beats * 32))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void plan_b();
    if (b_valid) return;
    if (bresps.size() == 0 || bresps[0].due > cycle || stall()) return;
    if (is_held(bresps[0].log_index)) return;
    b_valid = 1'b1;
    b_resp  = bresps[0].resp;
  endfunction

  // ==========================================================================
  // CYCLE LOOP
  // ==========================================================================
  function automatic void drive();
    vif.ar_ready = ar_ready;
    vif.aw_ready = aw_ready;
    vif.w_ready = w_ready;
    vif.r_valid = r_valid;
    vif.r_id = r_id;
    vif.r_data = r_data;
    vif.r_resp = r_resp;
    vif.r_last = r_last;
    vif.b_valid = b_valid;
    vif.b_id = 6'd0;
    vif.b_resp = b_resp;
  endfunction

  // Samples on the falling edge and drives just after the rising edge, so
  // every handshake seen here is the one the next rising edge completes.
  task automatic run();
    drive();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        abandon();
      end else begin
        accept_ar();
        retire_r();
        accept_aw();
        accept_w();
        complete_writes();
        retire_b();
        plan_r();
        plan_b();
        ar_ready = !stall();
        aw_ready = !stall();
        w_ready  = !stall();
      end
      @(posedge vif.clk);
      #1;
      drive();
    end
  endtask

endclass
