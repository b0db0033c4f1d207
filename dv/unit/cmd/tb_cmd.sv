`include "cn_stop_on_fail.svh"

module tb_cmd
  import cn_pkg::*;
#(
    parameter int unsigned IACT_DEPTH = IACT_RF_DEPTH,
    parameter int unsigned WGT_DEPTH  = WGT_RF_DEPTH
);

  localparam int unsigned NODES = 8;
  localparam logic [AXI_ADDR_W-1:0] RING_AREA = 40'h10_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] DESC_AREA = 40'h20_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] LOAD_ERROR_ADDR = 40'h33_4455_6600;
  localparam logic [AXI_ADDR_W-1:0] STORE_ERROR_ADDR = 40'h44_0000_0040;
  localparam logic [AXI_ADDR_W-1:0] SMALL_RING_AREA = 40'h18_0000_0000;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;

  cn_csr_if csr ();
  cn_fetch_if fetch ();
  cn_load_if load ();
  cn_store_if store ();
  cn_cfg_if cfg ();
  cn_tile_if tile[NODES] ();

  cn_cmd #(
      .NODES     (NODES),
      .MESH_ROWS (2),
      .MESH_COLS (4),
      .IACT_DEPTH(IACT_DEPTH),
      .WGT_DEPTH (WGT_DEPTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .fetch(fetch),
      .load (load),
      .store(store),
      .cfg  (cfg),
      .tile (tile)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // CHECKS
  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
      `CN_STOP_ON_FAIL(passed, failed)
    end
  endtask

  // ==========================================================================
  // DRAM AND FETCH MODEL
  // ==========================================================================
  logic [255:0] dram[logic [AXI_ADDR_W-1:0]];
  bit fetch_error_beat[logic [AXI_ADDR_W-1:0]];

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
    bit id;
    int ready_at;
  } fetch_req_t;

  fetch_req_t fetch_queue[$];
  logic [AXI_ADDR_W-1:0] fetch_log[$];
  int fetch_time[$];
  int fetch_beat;

  function automatic logic [255:0] beat_at(input logic [AXI_ADDR_W-1:0] addr);
    return dram.exists(addr) ? dram[addr] : '0;
  endfunction

  task automatic write_word(input logic [AXI_ADDR_W-1:0] addr, input logic [31:0] value);
    logic [AXI_ADDR_W-1:0] beat;
    logic [255:0] data;
    beat = {addr[AXI_ADDR_W-1:5], 5'b0};
    data = beat_at(beat);
    data[32*addr[4:2]+:32] = value;
    dram[beat] = data;
  endtask

  // ==========================================================================
  // LOAD AND STORE MODELS
  // ==========================================================================
  typedef struct {
    bit prologue;
    logic [31:0] tile;
    bit half;
    logic [1:0] ctx;
    int accepted;
    int due;
    int done;
    bit error;
    bit error_sent;
    bit discarded;
    bit restore;
    cn_stream_cfg_t cfg;
  } load_job_t;

  typedef struct {
    logic [31:0] tile;
    bit half;
    logic [1:0] ctx;
    int accepted;
    int read_due;
    int ack_due;
    int read;
    int acked;
    bit error;
    bit save;
    cn_stream_cfg_t cfg;
  } store_job_t;

  load_job_t load_log[$];
  int load_pending[$];  // indices into load_log, oldest first
  store_job_t store_log[$];
  int store_unread[$];
  int store_unacked[$];
  int load_error_job = -1;  // index of the load job that returns an error
  int load_hold_job = -1;  // index of a load job that stays in flight until cleared
  int load_error_ctx = -1;  // or the first load job of this context
  int store_error_job = -1;
  int discards;
  int discard_at;  // cycle of the first discard in the test
  int load_error_at;
  logic [1:0] discard_ctx;
  int load_min = 2;
  int load_latency = 20;
  int store_latency = 20;
  int store_ack_min = 1;  // cycles from a store's read to its B response, at least
  int ready_percent = 70;

  // ==========================================================================
  // NODE MODEL
  // ==========================================================================
  typedef struct {
    int started;
    int ended;
    bit half;
    bit first;
    bit last;
    logic [7:0] rank;
    logic [NODES-1:0] nodes;
    logic [NODES-1:0] aborted;
    logic [1:0] ring;
  } tile_rec_t;

  tile_rec_t tile_log[$];
  logic [NODES-1:0] node_busy;
  int node_timer[NODES];
  int node_abort_timer[NODES];
  bit node_stalled[NODES];
  int tile_min = 10;
  int tile_max = 40;
  int fault_node = -1;  // node that raises a watchdog fault in tile fault_tile
  int fault_tile = -1;
  logic [NODES-1:0] done_now;
  logic [NODES-1:0] fault_now;
  logic [NODES-1:0] start_seen;
  logic [NODES-1:0] abort_seen;
  logic [NODES-1:0] aborted_idle;  // nodes flushed while no tile ran there

  // ==========================================================================
  // CONFIGURATION AND STATUS MONITOR
  // ==========================================================================
  logic [31:0] shadow[CFG_WORDS];
  logic [31:0] active[CFG_WORDS];
  bit written[CFG_WORDS];
  int commits_load;
  int commits_compute;
  int commits_store;
  int commit_compute_at;
  int cfg_incomplete;
  int cfg_write_at[$];
  int compute_commit_at[$];
  int store_commit_at[$];

  typedef struct {
    cn_fault_e code;
    logic [1:0] ring;
    logic [AXI_ADDR_W-1:0] desc;
    logic [AXI_ADDR_W-1:0] addr;
    int at;
  } fault_rec_t;

  fault_rec_t fault_log[$];
  int ring_done_log[$];  // ring of every RING_DONE pulse, in order
  int layers_done;
  int tiles_done;
  int overruns;

  always @(negedge clk) begin
    if (rst_n) begin
      if (cfg.valid) begin
        shadow[cfg.addr]  = cfg.data;
        written[cfg.addr] = 1'b1;
        cfg_write_at.push_back(cycle);
      end
      if (cfg.commit_load) commits_load++;
      if (cfg.commit_store) begin
        commits_store++;
        store_commit_at.push_back(cycle);
      end
      if (cfg.commit_compute) begin
        commits_compute++;
        compute_commit_at.push_back(cycle);
        commit_compute_at = cycle;
        for (int a = 0; a < CFG_WORDS; a++) begin
          if (!written[a]) cfg_incomplete++;
          written[a] = 1'b0;
        end
        active = shadow;
      end
      if (csr.fault_valid) begin
        fault_log.push_back('{csr.fault_code, csr.fault_ring, csr.fault_desc, csr.fault_addr, cycle});
      end
      for (int r = 0; r < NUM_RINGS; r++) if (csr.ring_done[r]) ring_done_log.push_back(r);
      if (csr.layer_done) layers_done++;
      if (csr.tile_done) tiles_done++;
      if (csr.tile_overrun) overruns++;
    end
  end

  // ==========================================================================
  // MODEL PROCESS
  // ==========================================================================
  // Models sample DUT outputs on the falling edge and drive inputs for the
  // next rising edge. Event times are in cycles of that rising edge.
  task automatic models_reset();
    fetch.req_ready = 1'b0;
    fetch.rsp_valid = 1'b0;
    fetch.rsp_data  = '0;
    fetch.rsp_last  = 1'b0;
    fetch.rsp_id    = 1'b0;
    fetch.rsp_error = 1'b0;
    fetch_queue.delete();
    fetch_beat      = 0;
    load.job_ready  = 1'b0;
    load.done       = 1'b0;
    load.done_error = 1'b0;
    load.done_ctx   = '0;
    load.error      = 1'b0;
    load.error_ctx  = '0;
    load.error_addr = '0;
    load.idle       = 1'b1;
    load_pending.delete();
    store.job_ready  = 1'b0;
    store.read_done  = 1'b0;
    store.ack_done   = 1'b0;
    store.ack_error  = 1'b0;
    store.error_addr = '0;
    store.error_code = FAULT_STORE_ERROR;
    store.idle       = 1'b1;
    store_unread.delete();
    store_unacked.delete();
    node_busy = '0;
    done_now  = '0;
    fault_now = '0;
    for (int n = 0; n < NODES; n++) begin
      node_timer[n]       = 0;
      node_abort_timer[n] = 0;
      node_stalled[n]     = 1'b0;
    end
  endtask

  // interface arrays are indexed by constants only
  for (genvar n = 0; n < NODES; n++) begin : g_node_view
    assign start_seen[n]      = tile[n].start;
    assign abort_seen[n]      = tile[n].abort;
    assign tile[n].done       = done_now[n];
    assign tile[n].fault      = fault_now[n];
    assign tile[n].fault_code = fault_now[n] ? FAULT_WATCHDOG : FAULT_NONE;
    assign tile[n].empty      = !node_busy[n];
  end

  task automatic step_fetch();
    fetch.rsp_valid = 1'b0;
    fetch.rsp_last  = 1'b0;
    fetch.rsp_error = 1'b0;
    fetch.req_ready = $urandom_range(0, 99) < ready_percent;
    if (fetch.req_valid && fetch.req_ready) begin
      fetch_queue.push_back('{fetch.req_addr, int'(fetch.req_beats), fetch.req_id, cycle + $urandom_range(4, 30)});
      fetch_log.push_back(fetch.req_addr);
      fetch_time.push_back(cycle + 1);
    end
    if (fetch_queue.size() != 0 && fetch_queue[0].ready_at <= cycle) begin
      logic [AXI_ADDR_W-1:0] addr;
      addr = fetch_queue[0].addr + AXI_ADDR_W'(32 * fetch_beat);
      fetch.rsp_valid = 1'b1;
      fetch.rsp_data  = beat_at(addr);
      fetch.rsp_id    = fetch_queue[0].id;
      fetch.rsp_error = fetch_error_beat.exists(addr);
      fetch_beat++;
      if (fetch_beat == fetch_queue[0].beats) begin
        fetch.rsp_last = 1'b1;
        fetch_beat     = 0;
        void'(fetch_queue.pop_front());
      end
    end
  endtask

  task automatic step_load();
    load.done       = 1'b0;
    load.done_error = 1'b0;
    load.error      = 1'b0;
    // Discarded jobs still wait for their reads, which may return an error, but never report done.
    if (load.discard) begin
      if (discards == 0) discard_at = cycle + 1;
      discards++;
      discard_ctx = load.discard_ctx;
      foreach (load_pending[i]) begin
        if (load_log[load_pending[i]].ctx == load.discard_ctx) load_log[load_pending[i]].discarded = 1'b1;
      end
    end
    load.job_ready = $urandom_range(0, 99) < ready_percent;
    if (load.job_valid && load.job_ready) begin
      load_job_t job;
      job.prologue   = load.job_prologue;
      job.tile       = load.job_tile;
      job.half       = load.job_half;
      job.ctx        = load.job_ctx;
      job.accepted   = cycle + 1;
      job.due        = cycle + $urandom_range(load_min, load_latency);
      job.error_sent = 1'b0;
      job.done       = -1;
      job.error      = load_log.size() == load_error_job || 32'(job.ctx) == load_error_ctx;
      if (32'(job.ctx) == load_error_ctx) load_error_ctx = -1;
      job.discarded  = 1'b0;
      job.restore    = load.job_restore;
      job.cfg        = load.restore_cfg;
      load_pending.push_back(load_log.size());
      load_log.push_back(job);
    end
    if (load_pending.size() != 0 && load_pending[0] != load_hold_job && load_log[load_pending[0]].due <= cycle) begin
      int i;
      i = load_pending[0];
      if (load_log[i].error && !load_log[i].error_sent) begin
        load.error             = 1'b1;
        load.error_ctx         = load_log[i].ctx;
        load.error_addr        = LOAD_ERROR_ADDR;
        load_log[i].error_sent = 1'b1;
        load_log[i].due        = cycle + 4;
        load_error_at          = cycle + 1;
      end else if (!load.write_hold[load_log[i].ctx]) begin
        // the DMA keeps a held job's rows, discarded or not, until the hold drops
        load.done        = !load_log[i].discarded;
        load.done_error  = load_log[i].error;
        load.done_ctx    = load_log[i].ctx;
        load_log[i].done = cycle + 1;
        void'(load_pending.pop_front());
      end
    end
    load.idle = load_pending.size() == 0 && !(load.job_valid && load.job_ready);
  endtask

  task automatic step_store();
    // Idle follows the jobs taken and acknowledged before this cycle, as the DMA's registered job count does, so it
    // stays high in the cycle a job is taken. A tile store can be taken in the cycle its store group commits.
    store.idle = store_unacked.size() == 0;
    store.read_done = 1'b0;
    store.ack_done  = 1'b0;
    store.ack_error = 1'b0;
    store.job_ready = $urandom_range(0, 99) < ready_percent;
    if (store.job_valid && store.job_ready) begin
      store_job_t job;
      job.tile     = store.job_tile;
      job.half     = store.job_half;
      job.ctx      = store.job_ctx;
      job.accepted = cycle + 1;
      job.read_due = cycle + $urandom_range(2, store_latency);
      job.ack_due  = job.read_due + $urandom_range(store_ack_min, store_latency);
      job.read     = -1;
      job.acked    = -1;
      job.error    = store_log.size() == store_error_job;
      job.save     = store.job_save;
      job.cfg      = store.save_cfg;
      store_unread.push_back(store_log.size());
      store_unacked.push_back(store_log.size());
      store_log.push_back(job);
    end
    if (store_unread.size() != 0 && store_log[store_unread[0]].read_due <= cycle) begin
      store.read_done = 1'b1;
      store_log[store_unread[0]].read = cycle + 1;
      void'(store_unread.pop_front());
    end
    if (store_unacked.size() != 0 && store_log[store_unacked[0]].read >= 0 &&
        store_log[store_unacked[0]].ack_due <= cycle) begin
      store.ack_done = 1'b1;
      store.ack_error = store_log[store_unacked[0]].error;
      store.error_addr = STORE_ERROR_ADDR;
      store_log[store_unacked[0]].acked = cycle + 1;
      void'(store_unacked.pop_front());
    end
  endtask

  task automatic step_nodes();
    done_now  = '0;
    fault_now = '0;
    if (start_seen != '0) begin
      tile_rec_t rec;
      rec.started = cycle;
      rec.ended   = -1;
      rec.half    = tile[0].half;
      rec.first   = tile[0].first;
      rec.last    = tile[0].last;
      rec.rank    = tile[0].rank;
      rec.nodes   = start_seen;
      rec.aborted = '0;
      rec.ring    = u_dut.u_layer.ring;
      tile_log.push_back(rec);
    end
    for (int n = 0; n < NODES; n++) begin
      if (start_seen[n]) begin
        check(!node_busy[n] && node_abort_timer[n] == 0, $sformatf("start to idle node %0d", n));
        node_busy[n]        = 1'b1;
        node_timer[n]       = $urandom_range(tile_min, tile_max);
        node_stalled[n]     = 1'b0;
        node_abort_timer[n] = 0;
      end else if (abort_seen[n]) begin
        // an idle node flushes too and reports done when its links are empty
        if (node_busy[n]) tile_log[tile_log.size()-1].aborted[n] = 1'b1;
        else aborted_idle[n] = 1'b1;
        node_busy[n]        = 1'b1;
        node_abort_timer[n] = $urandom_range(3, 8) - 1;
      end else if (node_busy[n]) begin
        if (node_abort_timer[n] != 0) begin
          node_abort_timer[n]--;
          if (node_abort_timer[n] == 0) begin
            done_now[n]  = 1'b1;
            node_busy[n] = 1'b0;
          end
        end else if (!node_stalled[n]) begin
          node_timer[n]--;
          if (n == fault_node && tile_log.size() - 1 == fault_tile && node_timer[n] == 3) begin
            fault_now[n]    = 1'b1;
            node_stalled[n] = 1'b1;
          end else if (node_timer[n] == 0) begin
            done_now[n]  = 1'b1;
            node_busy[n] = 1'b0;
          end
        end
      end
    end
    if (done_now != '0 && tile_log.size() != 0) begin
      if ((node_busy & tile_log[tile_log.size()-1].nodes) == '0 && tile_log[tile_log.size()-1].ended < 0) begin
        tile_log[tile_log.size()-1].ended = cycle + 1;
      end
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      step_fetch();
      step_load();
      step_store();
      step_nodes();
    end
  end

  // ==========================================================================
  // FOUR-NODE INSTANCE
  // ==========================================================================
  // A second command processor built for four nodes, with its own reset. It
  // reads entries and descriptors from the same memory, and its load, store
  // and tile ports stay idle, so a layer it accepts runs no tile.
  localparam int unsigned SMALL_NODES = 4;

  logic small_rst_n;
  cn_csr_if small_csr ();
  cn_fetch_if small_fetch ();
  cn_load_if small_load ();
  cn_store_if small_store ();
  cn_cfg_if small_cfg ();
  cn_tile_if small_tile[SMALL_NODES] ();

  cn_cmd #(
      .NODES     (SMALL_NODES),
      .MESH_ROWS (2),
      .MESH_COLS (2),
      .IACT_DEPTH(IACT_DEPTH),
      .WGT_DEPTH (WGT_DEPTH)
  ) u_small (
      .clk  (clk),
      .rst_n(small_rst_n),
      .csr  (small_csr),
      .fetch(small_fetch),
      .load (small_load),
      .store(small_store),
      .cfg  (small_cfg),
      .tile (small_tile)
  );

  for (genvar n = 0; n < SMALL_NODES; n++) begin : g_small_node
    assign small_tile[n].done       = 1'b0;
    assign small_tile[n].fault      = 1'b0;
    assign small_tile[n].fault_code = FAULT_NONE;
    assign small_tile[n].empty      = 1'b1;
  end

  initial begin
    small_rst_n                  = 1'b0;
    small_csr.enable             = 1'b1;
    small_csr.halt               = 1'b0;
    small_csr.glb_ready          = 1'b1;
    small_csr.ring_size_log2     = '0;
    small_csr.ring_size_log2[0]  = 4'd4;
    small_csr.ring_head          = '0;
    small_csr.doorbell           = '0;
    small_csr.ring_clear         = '0;
    small_csr.ring_save          = '0;
    small_csr.tile_limit         = '0;
    small_csr.watchdog_limit     = '0;
    small_csr.sem_count          = '0;
    small_csr.sem_faulted        = '0;
    small_csr.sem_signal_ready   = 1'b0;
    small_csr.sem_take_done      = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) small_csr.ring_base[r] = SMALL_RING_AREA + AXI_ADDR_W'(r) * 40'h1_0000;
    small_load.job_ready         = 1'b0;
    small_load.done              = 1'b0;
    small_load.done_error        = 1'b0;
    small_load.done_ctx          = '0;
    small_load.error             = 1'b0;
    small_load.error_ctx         = '0;
    small_load.error_addr        = '0;
    small_load.idle              = 1'b1;
    small_store.job_ready        = 1'b0;
    small_store.read_done        = 1'b0;
    small_store.ack_done         = 1'b0;
    small_store.ack_error        = 1'b0;
    small_store.error_addr       = '0;
    small_store.error_code       = FAULT_STORE_ERROR;
    small_store.idle             = 1'b1;
  end

  fetch_req_t small_fetch_queue[$];
  int small_fetch_beat;
  fault_rec_t small_fault_log[$];
  int small_cfg_writes;

  // every request is taken at once and answered 4 cycles later
  always @(negedge clk) begin
    small_fetch.rsp_valid = 1'b0;
    small_fetch.rsp_last  = 1'b0;
    small_fetch.rsp_error = 1'b0;
    small_fetch.req_ready = 1'b1;
    if (!small_rst_n) begin
      small_fetch_queue.delete();
      small_fetch_beat = 0;
    end else begin
      if (small_fetch.req_valid) begin
        small_fetch_queue.push_back('{small_fetch.req_addr, int'(small_fetch.req_beats), small_fetch.req_id, cycle + 4});
      end
      if (small_fetch_queue.size() != 0 && small_fetch_queue[0].ready_at <= cycle) begin
        small_fetch.rsp_valid = 1'b1;
        small_fetch.rsp_data  = beat_at(small_fetch_queue[0].addr + AXI_ADDR_W'(32 * small_fetch_beat));
        small_fetch.rsp_id    = small_fetch_queue[0].id;
        small_fetch_beat++;
        if (small_fetch_beat == small_fetch_queue[0].beats) begin
          small_fetch.rsp_last = 1'b1;
          small_fetch_beat     = 0;
          void'(small_fetch_queue.pop_front());
        end
      end
      if (small_csr.fault_valid) begin
        small_fault_log.push_back('{small_csr.fault_code, small_csr.fault_ring, small_csr.fault_desc,
                                    small_csr.fault_addr, cycle});
      end
      if (small_cfg.valid) small_cfg_writes++;
    end
  end

  // ==========================================================================
  // SEMAPHORE MODEL
  // ==========================================================================
  typedef struct {
    logic [1:0] dest;
    logic [3:0] index;
    int at;
  } signal_rec_t;

  logic [NUM_SEMS-1:0][7:0] sem_value;
  logic [NUM_SEMS-1:0] sem_bad;
  signal_rec_t signal_log[$];
  int signal_ready_percent = 50;
  int takes;

  assign csr.sem_count     = sem_value;
  assign csr.sem_faulted   = sem_bad;
  assign csr.sem_take_done = csr.sem_take_valid && !sem_bad[csr.sem_take_index] &&
      sem_value[csr.sem_take_index] >= csr.sem_take_count;

  // the subtraction lands on the same rising edge the command processor sees it
  always @(posedge clk) begin
    if (rst_n && csr.sem_take_done) begin
      sem_value[csr.sem_take_index] <= sem_value[csr.sem_take_index] - csr.sem_take_count;
      takes <= takes + 1;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      sem_value = '0;
      sem_bad   = '0;
      csr.sem_signal_ready = 1'b0;
    end else begin
      csr.sem_signal_ready = csr.sem_signal_valid && $urandom_range(0, 99) < signal_ready_percent;
      if (csr.sem_signal_ready) signal_log.push_back('{csr.sem_signal_dest, csr.sem_signal_index, cycle + 1});
    end
  end

  // ==========================================================================
  // HOST SIDE
  // ==========================================================================
  logic [NUM_RINGS-1:0][RING_IDX_W-1:0] head;

  task automatic host_reset();
    csr.enable         = 1'b0;
    csr.halt           = 1'b0;
    csr.glb_ready      = 1'b1;
    csr.ring_size_log2 = '0;
    csr.ring_head      = '0;
    csr.doorbell       = '0;
    csr.ring_clear     = '0;
    csr.ring_save      = '0;
    csr.tile_limit     = '0;
    csr.watchdog_limit = 32'h0001_0000;
    head               = '0;
    for (int r = 0; r < NUM_RINGS; r++) csr.ring_base[r] = RING_AREA + AXI_ADDR_W'(r) * 40'h1_0000;
  endtask

  function automatic logic [AXI_ADDR_W-1:0] entry_addr(input int ring, input int index);
    return csr.ring_base[ring] + AXI_ADDR_W'(32 * index);
  endfunction

  // entry at HEAD, then HEAD advances; the doorbell follows with ring_doorbell
  task automatic push_entry(input int ring, input cn_entry_type_e kind, input bit irq,
                            input logic [AXI_ADDR_W-1:0] desc);
    logic [AXI_ADDR_W-1:0] addr;
    logic [RING_IDX_W-1:0] mask;
    addr = entry_addr(ring, int'(head[ring]));
    dram[addr] = '0;
    write_word(addr, {23'b0, irq, 4'b0, kind});
    write_word(addr + 4, desc[31:0]);
    write_word(addr + 8, {24'b0, desc[39:32]});
    mask = RING_IDX_W'((1 << csr.ring_size_log2[ring]) - 1);
    head[ring] = (head[ring] + 1'b1) & mask;
  endtask

  task automatic push_sync(input int ring, input cn_entry_type_e kind, input bit irq, input logic [15:0] word3);
    logic [AXI_ADDR_W-1:0] addr;
    addr = entry_addr(ring, int'(head[ring]));
    push_entry(ring, kind, irq, '0);
    write_word(addr + 12, {16'b0, word3});
  endtask

  task automatic ring_doorbell(input int ring);
    @(negedge clk);
    csr.ring_head[ring] = head[ring];
    csr.doorbell[ring]  = 1'b1;
    @(negedge clk);
    csr.doorbell = '0;
  endtask

  task automatic clear_ring(input int ring);
    @(negedge clk);
    csr.ring_clear[ring] = 1'b1;
    @(negedge clk);
    csr.ring_clear = '0;
  endtask

  task automatic wait_idle(input int limit, input string what);
    int waited;
    waited = 0;
    repeat (4) @(negedge clk);
    while (!(csr.idle && tail_caught_up()) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(waited < limit, $sformatf("%s finishes", what));
  endtask

  function automatic bit tail_caught_up();
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (csr.ring_tail[r] != head[r] && csr.ring_state[r] != RING_FAULTED) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // DESCRIPTORS
  // ==========================================================================
  typedef logic [31:0] desc_t[DESC_WORDS];

  function automatic logic [31:0] stream_word0(input bit enable, input bit static_region, input bit streaming);
    return {16'd4, 8'h00, 5'b0, streaming, static_region, enable};
  endfunction

  // A legal descriptor: weights static, iacts streamed per tile, store per last tile.
  function automatic desc_t base_desc(input logic [7:0] node_mask, input logic [3:0] reduce_mask,
                                      input logic [31:0] tile_counts);
    desc_t d;
    foreach (d[w]) d[w] = 32'h0;
    d[DW_HEADER] = {16'hFFFF, 8'h00, DESC_VERSION};
    d[DW_FLAGS]  = {12'b0, reduce_mask, node_mask, 8'b0};
    d[DW_TILES]  = tile_counts;
    for (int p = 0; p < 4; p++) begin
      for (int n = 0; n < 8; n++) if (node_mask[n]) d[DW_ROUTE+p][4*n+:4] = {1'b1, 3'(n)};
    end
    d[DW_LOAD_W]     = stream_word0(1'b1, 1'b1, 1'b0);
    d[DW_LOAD_W+3]   = 32'h0001_0001;
    d[DW_LOAD_W+4]   = 32'h0000_0001;
    d[DW_LOAD_I]     = stream_word0(1'b1, 1'b0, 1'b1);
    d[DW_LOAD_I+3]   = 32'h0004_0010;
    d[DW_LOAD_I+4]   = 32'h0000_0002;
    d[DW_STORE]      = stream_word0(1'b1, 1'b0, 1'b1);
    d[DW_STORE+3]    = 32'h0001_0008;
    d[DW_STORE+4]    = 32'h0000_0001;
    d[DW_PPU]        = 32'h8000_A000;  // clamp minimum -128, streaming, enable
    d[DW_PPU+5]      = 32'h7F40_0000;  // clamp maximum 127, 64 channels
    d[DW_CLUSTER+11] = {18'b0, 6'(WGT_DEPTH), 2'b0, 6'(IACT_DEPTH)};  // releases of whole register files
    return d;
  endfunction

  task automatic put_desc(input logic [AXI_ADDR_W-1:0] addr, input desc_t d);
    for (int w = 0; w < DESC_WORDS; w++) write_word(addr + AXI_ADDR_W'(4 * w), d[w]);
  endtask

  function automatic logic [14:0] sel(input cn_route_sel_e n, input cn_route_sel_e s, input cn_route_sel_e e,
                                      input cn_route_sel_e w, input cn_route_sel_e l);
    return {l, w, e, s, n};
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic start_test(input string name);
    $display("-- %s", name);
    fault_log.delete();
    ring_done_log.delete();
    tile_log.delete();
    load_log.delete();
    store_log.delete();
    fetch_log.delete();
    fetch_time.delete();
    load_error_job  = -1;
    load_error_ctx  = -1;
    load_hold_job   = -1;
    store_error_job = -1;
    fault_node      = -1;
    fault_tile      = -1;
    layers_done     = 0;
    tiles_done      = 0;
    overruns        = 0;
    discards        = 0;
    discard_at      = -1;
    aborted_idle    = '0;
    signal_log.delete();
    takes           = 0;
    cfg_write_at.delete();
    compute_commit_at.delete();
    store_commit_at.delete();
  endtask

  task automatic test_nop_doorbells();
    start_test("nop doorbells");
    @(negedge clk);
    for (int r = 0; r < NUM_RINGS; r++) csr.ring_size_log2[r] = 4'd4;
    csr.enable = 1'b1;
    for (int r = 0; r < NUM_RINGS; r++) begin
      push_entry(r, ENTRY_NOP, 1'b1, '0);
      push_entry(r, ENTRY_NOP, 1'b0, '0);
      ring_doorbell(r);
    end
    wait_idle(2000, "NOP entries");
    for (int r = 0; r < NUM_RINGS; r++) begin
      check(csr.ring_tail[r] == 12'd2, $sformatf("ring %0d tail after two NOPs", r));
      check(csr.ring_state[r] == RING_IDLE, $sformatf("ring %0d back to IDLE", r));
    end
    check(ring_done_log.size() == 4, "one RING_DONE per entry with the IRQ flag");
    check(fault_log.size() == 0 && layers_done == 0, "NOPs raise no fault and run no layer");
    check(fetch_log.size() == 8, "one entry read per NOP");
  endtask

  task automatic test_priority();
    start_test("priority between rings");
    @(negedge clk);
    csr.enable = 1'b0;
    for (int i = 0; i < 3; i++) push_entry(2, ENTRY_NOP, 1'b1, '0);
    for (int i = 0; i < 3; i++) push_entry(1, ENTRY_NOP, 1'b1, '0);
    ring_doorbell(2);
    ring_doorbell(1);
    repeat (20) @(negedge clk);
    check(fetch_log.size() == 0, "nothing fetched while disabled");
    check(csr.idle, "idle while disabled");
    csr.enable = 1'b1;
    wait_idle(2000, "two rings of NOPs");
    check(ring_done_log.size() == 6, "six entries completed");
    if (ring_done_log.size() == 6) begin
      check(ring_done_log[0] == 1 && ring_done_log[1] == 1 && ring_done_log[2] == 1, "ring 1 served first");
      check(ring_done_log[3] == 2 && ring_done_log[4] == 2 && ring_done_log[5] == 2, "ring 2 served after");
    end
    // glb_ready and halt gate new entries
    csr.glb_ready = 1'b0;
    push_entry(0, ENTRY_NOP, 1'b1, '0);
    ring_doorbell(0);
    repeat (30) @(negedge clk);
    check(csr.ring_tail[0] != head[0], "doorbell recorded but not served before GLB ready");
    csr.halt      = 1'b1;
    csr.glb_ready = 1'b1;
    repeat (30) @(negedge clk);
    check(csr.ring_tail[0] != head[0] && csr.idle, "halted instance starts no entry and is idle");
    csr.halt = 1'b0;
    wait_idle(500, "entry after halt released");
    check(csr.ring_tail[0] == head[0], "entry served after halt released");
  endtask

  task automatic test_ring_wrap();
    int first;
    start_test("ring wrap");
    @(negedge clk);
    // ring 3 holds four entries; tail is at 2 from the first test
    csr.ring_size_log2[3] = 4'd2;
    head[3] = csr.ring_tail[3];
    for (int i = 0; i < 3; i++) push_entry(3, ENTRY_NOP, 1'b0, '0);
    ring_doorbell(3);
    wait_idle(1000, "three entries");
    for (int i = 0; i < 3; i++) push_entry(3, ENTRY_NOP, 1'b1, '0);
    ring_doorbell(3);
    wait_idle(1000, "three entries across the wrap");
    check(csr.ring_tail[3] == head[3], "tail follows head across the wrap");
    check(fetch_log.size() == 6, "six entries read");
    first = 2;
    for (int i = 0; i < fetch_log.size(); i++) begin
      check(fetch_log[i] == entry_addr(3, (first + i) % 4), $sformatf("entry %0d address wraps modulo 4", i));
    end
  endtask

  task automatic run_layer(input int ring, input desc_t d, input logic [AXI_ADDR_W-1:0] addr, input bit irq,
                           input int limit);
    put_desc(addr, d);
    push_entry(ring, ENTRY_LAYER, irq, addr);
    ring_doorbell(ring);
    wait_idle(limit, $sformatf("layer at 0x%010h", addr));
  endtask

  task automatic check_fault(input cn_fault_e code, input int ring, input logic [AXI_ADDR_W-1:0] desc,
                             input logic [AXI_ADDR_W-1:0] addr, input string what);
    check(fault_log.size() == 1, $sformatf("%s: one fault reported (%0d)", what, fault_log.size()));
    if (fault_log.size() != 0) begin
      check(fault_log[0].code == code, $sformatf("%s: code %0d seen %0d", what, code, fault_log[0].code));
      check(fault_log[0].ring == 2'(ring), $sformatf("%s: ring", what));
      check(fault_log[0].desc == desc, $sformatf("%s: descriptor address %h", what, fault_log[0].desc));
      check(fault_log[0].addr == addr, $sformatf("%s: fault address %h", what, fault_log[0].addr));
    end
    check(csr.ring_state[ring] == RING_FAULTED, $sformatf("%s: ring FAULTED", what));
    check(csr.ring_tail[ring] == head[ring], $sformatf("%s: tail past the entry", what));
  endtask

  task automatic test_desc_fault();
    desc_t d;
    int commits;
    start_test("descriptor fault");
    commits = commits_compute;
    d = base_desc(8'hFF, 4'h0, 32'h0);
    d[DW_HEADER][7:0] = 8'd2;
    run_layer(1, d, DESC_AREA + 40'h200, 1'b1, 2000);
    check_fault(FAULT_DESC_INVALID, 1, DESC_AREA + 40'h200, '0, "version 2");
    check(load_log.size() == 0 && tile_log.size() == 0 && commits_compute == commits, "no work for a bad descriptor");
    check(ring_done_log.size() == 0, "no RING_DONE for a faulted entry");

    // a FAULTED ring is skipped while the others go on
    push_entry(1, ENTRY_NOP, 1'b1, '0);
    ring_doorbell(1);
    push_entry(2, ENTRY_NOP, 1'b1, '0);
    ring_doorbell(2);
    repeat (200) @(negedge clk);
    check(csr.ring_tail[1] != head[1], "FAULTED ring not served");
    check(csr.ring_tail[2] == head[2], "other ring served");
    clear_ring(1);
    wait_idle(500, "cleared ring");
    check(csr.ring_tail[1] == head[1] && csr.ring_state[1] == RING_IDLE, "cleared ring served again");

    // more checks at decode
    for (int c = 0; c < 17; c++) begin
      start_test($sformatf("descriptor check %0d", c));
      d = base_desc(8'h0F, 4'h0, 32'h0);
      case (c)
        0: begin  // FP8 with a reduction group of 32
          d[DW_FLAGS][1:0]   = 2'd2;
          d[DW_FLAGS][22:20] = 3'd5;
        end
        1: begin  // E4M3 clamp -1 above -2, in order as signed bytes
          d[DW_FLAGS][1:0]   = 2'd2;
          d[DW_PPU][31:24]   = 8'hB8;
          d[DW_PPU+5][31:24] = 8'hC0;
        end
        2: d[DW_FLAGS][22:20] = 3'd5;  // group of 32
        3: d[DW_FLAGS][25:24] = 2'd1;  // drain destination 1
        4: d[DW_ROUTE+2][4*5+:4] = 4'b1_000;  // destination outside the mask
        5: d[DW_ROUTE+PLANE_PSUM] = {16'b0, 4'b1_001, 4'b1_000, 4'b0, 4'b1_001};  // source 1 twice
        6: begin  // clamp maximum below minimum
          d[DW_PPU][31:24]   = 8'h10;
          d[DW_PPU+5][31:24] = 8'h0F;
        end
        7: d[DW_LOAD_I+3] = 32'h0004_0000;  // zero count
        8: d[DW_STORE][1] = 1'b1;  // static store
        9: begin  // save of 4 x 512 words plus a 32-byte output half
          d[DW_PSUM_WR]   = 32'h0000_8000;
          d[DW_PSUM_WR+1] = 32'h0000_01FF;
        end
        10: begin  // 300 save rows from row 1,800 pass row 2,047
          d[DW_PSUM_WR]   = 32'h0000_8708;
          d[DW_PSUM_WR+1] = 32'h0000_0195;
        end
        11: d[DW_ROUTE+PLANE_PSUM] = {24'b0, 4'b1_001, 4'b0};  // node 1 its own source
        12: d[DW_LOAD_I][7:4] = 4'd4;  // element pad bytes equal to the element
        13: d[DW_LOAD_W][7:4] = 4'd15;  // and above it
        14: begin  // pooling stride field 3
          d[DW_FLAGS][3] = 1'b1;
          {d[DW_FLAGS][26], d[DW_FLAGS][6]} = 2'b11;
        end
        15: begin  // every column of a block of 6 cut
          d[DW_FLAGS][3] = 1'b1;
          d[DW_CLUSTER+1][7:0] = 8'd5;
          d[DW_PSUM_RD][23:16] = 8'd6;
        end
        16: begin  // 9 rows cut from a block of 4
          d[DW_FLAGS][3] = 1'b1;
          d[DW_CLUSTER+1][15:8] = 8'd3;
          d[DW_PSUM_RD][31:24] = 8'd9;
        end
        default: ;
      endcase
      run_layer(0, d, DESC_AREA + 40'h400, 1'b0, 2000);
      check_fault(FAULT_DESC_INVALID, 0, DESC_AREA + 40'h400, '0, $sformatf("check %0d", c));
      check(load_log.size() == 0 && tile_log.size() == 0, "no work for a bad descriptor");
      clear_ring(0);
    end

    // FP8 descriptors that pass
    for (int c = 0; c < 3; c++) begin
      start_test($sformatf("FP8 descriptor accepted %0d", c));
      d = base_desc(8'h0F, 4'h0, 32'h0);
      case (c)
        0: begin  // E4M3 clamp -2 to -1, out of order as signed bytes
          d[DW_FLAGS][1:0]   = 2'd2;
          d[DW_PPU][31:24]   = 8'hC0;
          d[DW_PPU+5][31:24] = 8'hB8;
        end
        1: begin  // E5M2 clamp +0 to -0
          d[DW_FLAGS][1:0]   = 2'd3;
          d[DW_PPU][31:24]   = 8'h00;
          d[DW_PPU+5][31:24] = 8'h80;
        end
        default: begin  // E5M2 average pooling
          d[DW_FLAGS][1:0] = 2'd3;
          d[DW_FLAGS][4:3] = 2'b11;
        end
      endcase
      run_layer(0, d, DESC_AREA + 40'h400, 1'b0, 2000);
      check(fault_log.size() == 0 && layers_done == 1, $sformatf("FP8 descriptor %0d accepted", c));
    end

    // pooling at stride 3 with one column and one row left of the block, and the
    // same fields ignored while pooling is off
    for (int c = 0; c < 2; c++) begin
      start_test($sformatf("pooling extent accepted %0d", c));
      d = base_desc(8'h0F, 4'h0, 32'h0);
      d[DW_FLAGS][3] = c == 0;
      {d[DW_FLAGS][26], d[DW_FLAGS][6]} = c == 0 ? 2'b10 : 2'b11;
      d[DW_CLUSTER+1][15:0] = 16'h0506;
      d[DW_PSUM_RD][31:16] = c == 0 ? 16'h0506 : 16'hFFFF;
      run_layer(0, d, DESC_AREA + 40'h400, 1'b0, 2000);
      check(fault_log.size() == 0 && layers_done == 1, $sformatf("pooling extent descriptor %0d accepted", c));
    end

    // element pad bytes below the element size, and a store's short count in the same bits
    start_test("element pad accepted");
    d = base_desc(8'h0F, 4'h0, 32'h0);
    d[DW_LOAD_I][7:4] = 4'd3;
    d[DW_STORE][7:4] = 4'd7;
    run_layer(0, d, DESC_AREA + 40'h400, 1'b0, 2000);
    check(fault_log.size() == 0 && layers_done == 1, "element pad of 3 in 4 bytes and a store short count accepted");

    // FP8 reduces in groups, chains and tiles like the integer modes
    start_test("FP8 reduction accepted");
    d = base_desc(8'h0F, 4'h1, 32'h0000_0001);
    d[DW_FLAGS][1:0] = 2'd3;
    d[DW_FLAGS][22:20] = 3'd4;
    d[DW_FLAGS][27] = 1'b1;
    d[DW_ROUTE+PLANE_PSUM] = {16'b0, 4'b1_010, 4'b1_001, 4'b1_000, 4'b0};
    run_layer(0, d, DESC_AREA + 40'h400, 1'b0, 4000);
    check(fault_log.size() == 0 && layers_done == 1, "FP8 layer with a group of 16, a chain and GLB psums accepted");

    // just within the save bound
    start_test("save bound met");
    d = base_desc(8'h0F, 4'h0, 32'h0);
    d[DW_PSUM_WR]   = 32'h0000_8000;
    d[DW_PSUM_WR+1] = 32'h0000_01FE;
    run_layer(0, d, DESC_AREA + 40'h400, 1'b0, 2000);
    check(fault_log.size() == 0 && layers_done == 1, "save of 4 x 510 words plus 32 bytes accepted");

    // an unsupported entry type
    start_test("entry type");
    push_entry(2, cn_entry_type_e'(4'd5), 1'b1, '0);
    ring_doorbell(2);
    wait_idle(500, "entry type 5");
    check_fault(FAULT_DESC_INVALID, 2, entry_addr(2, int'(head[2]) - 1), '0, "entry type 5");
    clear_ring(2);
  endtask

  task automatic test_route_conflict();
    desc_t d;
    start_test("route conflict");
    d = base_desc(8'hFF, 4'h0, 32'h0);
    // iact plane 0: 0 -> 3 and 1 -> 2 both need the east output of node 1
    d[DW_ROUTE+PLANE_I0] = '0;
    d[DW_ROUTE+PLANE_I0][4*3+:4] = 4'b1_000;
    d[DW_ROUTE+PLANE_I0][4*2+:4] = 4'b1_001;
    run_layer(3, d, DESC_AREA + 40'h600, 1'b0, 2000);
    check_fault(FAULT_ROUTE_CONFLICT, 3, DESC_AREA + 40'h600, '0, "route conflict");
    check(load_log.size() == 0 && tile_log.size() == 0, "no work after a route conflict");
    clear_ring(3);
  endtask

  // The record holds the ARADDR of the failing burst, so an error on beat 3 of
  // the first 8-beat descriptor read names D and one on beat 10 names D + 256.
  task automatic test_fetch_error();
    desc_t d;
    logic [AXI_ADDR_W-1:0] bad;
    for (int burst = 0; burst < 2; burst++) begin
      start_test($sformatf("descriptor fetch error in read %0d", burst));
      d = base_desc(8'hFF, 4'h0, 32'h0);
      bad = DESC_AREA + 40'h800 + (burst == 0 ? 40'h060 : 40'h140);
      fetch_error_beat[bad] = 1'b1;
      run_layer(2, d, DESC_AREA + 40'h800, 1'b1, 2000);
      check_fault(FAULT_FETCH, 2, DESC_AREA + 40'h800, DESC_AREA + 40'h800 + AXI_ADDR_W'(256 * burst),
                  $sformatf("descriptor read %0d error", burst));
      fetch_error_beat.delete(bad);
      clear_ring(2);
    end

    start_test("entry fetch error");
    bad = entry_addr(2, int'(head[2]));
    fetch_error_beat[bad] = 1'b1;
    push_entry(2, ENTRY_NOP, 1'b1, '0);
    ring_doorbell(2);
    wait_idle(500, "entry read error");
    check_fault(FAULT_FETCH, 2, bad, bad, "entry read error");
    fetch_error_beat.delete(bad);
    clear_ring(2);
  endtask

  // The output of a tile has one copy when the post-processor writes a plain
  // region or the final destination of drained psums is the GLB psum region.
  function automatic bit one_copy_output(input logic [31:0] flags, input logic [31:0] ppu);
    return flags[25:24] == 2'd2 || (ppu[15] && !ppu[13]);
  endfunction

  // three-pointer ordering of a finished or faulted layer
  task automatic check_ordering(input int ring, input int tiles, input logic [31:0] counts,
                                input logic [3:0] reduce_mask, input bit complete);
    int tile_jobs[$];
    int n;
    int stores;
    logic [7:0] index[4];
    bit prologue_seen;
    int prologue_done;

    prologue_seen = 1'b0;
    foreach (load_log[i]) begin
      if (load_log[i].prologue) begin
        check(i == 0 && !prologue_seen, "one prologue, ahead of every tile load");
        prologue_seen = 1'b1;
        prologue_done = load_log[i].done;
      end else begin
        tile_jobs.push_back(i);
      end
    end
    check(prologue_seen, "prologue load issued");
    if (complete) check(tile_jobs.size() == tiles, $sformatf("%0d tile loads (%0d)", tiles, tile_jobs.size()));
    if (complete) check(tile_log.size() == tiles, $sformatf("%0d compute tiles (%0d)", tiles, tile_log.size()));

    for (int l = 0; l < 4; l++) index[l] = 0;
    n = 0;
    stores = 0;
    foreach (tile_log[t]) begin
      bit first;
      bit last;
      first = 1'b1;
      last  = 1'b1;
      for (int l = 0; l < 4; l++) begin
        if (reduce_mask[l] && index[l] != 0) first = 1'b0;
        if (reduce_mask[l] && index[l] != counts[8*l+:8]) last = 1'b0;
      end
      check(tile_log[t].half == t[0], $sformatf("tile %0d half", t));
      check(tile_log[t].first == first && tile_log[t].last == last, $sformatf("tile %0d first and last", t));
      check(tile_log[t].started > prologue_done && prologue_done > 0, $sformatf("tile %0d after the prologue", t));
      if (t < tile_jobs.size()) begin
        load_job_t job;
        job = load_log[tile_jobs[t]];
        check(job.tile == {index[3], index[2], index[1], index[0]}, $sformatf("load %0d tile indices", t));
        check(job.half == t[0] && job.ctx == 2'(ring), $sformatf("load %0d half and context", t));
        check(job.done > 0 && tile_log[t].started > job.done, $sformatf("tile %0d starts after its load", t));
      end else begin
        check(1'b0, $sformatf("tile %0d started without a load", t));
      end
      if (t >= 1) begin
        check(tile_log[t].started > tile_log[t-1].ended && tile_log[t-1].ended > 0, $sformatf(
              "tile %0d starts after tile %0d ended", t, t - 1));
      end
      if (t >= 1 && tile_log[t-1].last && one_copy_output(active[DW_FLAGS], active[DW_PPU])) begin
        int s;
        s = 0;
        for (int u = 0; u < t - 1; u++) if (tile_log[u].last) s++;
        check(s < store_log.size() && store_log[s].read > 0 && tile_log[t].started > store_log[s].read, $sformatf(
              "tile %0d with one output copy starts after the store of tile %0d read its rows", t, t - 1));
      end
      if (t >= 2 && tile_log[t-2].last) begin
        // the store of tile t-2 is the one issued after every earlier last tile
        int s;
        s = 0;
        for (int u = 0; u < t - 2; u++) if (tile_log[u].last) s++;
        check(s < store_log.size() && store_log[s].read > 0 && tile_log[t].started > store_log[s].read, $sformatf(
              "tile %0d starts after the store of tile %0d read its rows", t, t - 2));
      end
      if (tile_log[t].last && tile_log[t].ended > 0 && tile_log[t].aborted == '0) begin
        check(stores < store_log.size(), $sformatf("store issued for last tile %0d", t));
        if (stores < store_log.size()) begin
          check(store_log[stores].tile == {index[3], index[2], index[1], index[0]} && store_log[stores].half == t[0],
                $sformatf("store %0d tile and half", stores));
          check(store_log[stores].accepted >= tile_log[t].ended, $sformatf("store %0d after its tile", stores));
        end
        stores++;
      end
      // next tile index
      for (int l = 0; l < 4; l++) begin
        if (index[l] == counts[8*l+:8]) begin
          index[l] = 0;
        end else begin
          index[l]++;
          break;
        end
      end
    end
    check(stores == store_log.size(), $sformatf("stores only for last tiles (%0d of %0d)", stores, store_log.size()));

    // load n after compute n-2 ended
    foreach (tile_jobs[k]) begin
      if (k >= 2) begin
        check(
            k - 2 < tile_log.size() && tile_log[k-2].ended > 0 && load_log[tile_jobs[k]].accepted > tile_log[k-2].ended,
            $sformatf("load %0d after tile %0d ended", k, k - 2));
      end
    end
  endtask

  task automatic test_three_pointer();
    desc_t d;
    logic [31:0] counts;
    int last_ack;
    int ring_done_at;
    int commits_before[3];
    start_test("three-pointer tile loop");
    // an early load commit of a dropped entry commits the load group alone, so only this layer's commits count
    commits_before = '{commits_load, commits_compute, commits_store};
    tile_min = 5;
    tile_max = 60;
    load_latency = 60;
    store_latency = 90;
    counts = 32'h0000_0301;  // 2 x 4 tiles, level 0 reduces
    d = base_desc(8'b1011_0110, 4'b0001, counts);
    @(negedge clk);
    csr.tile_limit = 32'd30;
    run_layer(0, d, DESC_AREA + 40'hA00, 1'b1, 20000);
    check(fault_log.size() == 0, "layer completes without fault");
    check(layers_done == 1 && ring_done_log.size() == 1 && ring_done_log[0] == 0, "layer done and RING_DONE");
    check(tiles_done == 8, "eight tiles counted");
    check(tile_log.size() != 0 && tile_log[0].nodes == 8'b1011_0110, "start only to masked nodes");
    check_ordering(0, 8, counts, 4'b0001, 1'b1);
    last_ack = 0;
    foreach (store_log[s]) if (store_log[s].acked > last_ack) last_ack = store_log[s].acked;
    check(store_log.size() == 4 && last_ack > 0, "four stores acknowledged");
    check(commits_load - commits_before[0] == 1 && commits_compute - commits_before[1] == 1 &&
          commits_store - commits_before[2] == 1, "three commit groups");
    check(cfg_incomplete == 0, "every shadow word written before each commit");
    begin
      int expected_overruns;
      expected_overruns = 0;
      // duration counts from the start pulse to the last done pulse
      foreach (tile_log[t]) if (tile_log[t].ended - 1 - tile_log[t].started > 30) expected_overruns++;
      check(overruns == expected_overruns, $sformatf("tile overruns %0d expected %0d", overruns, expected_overruns));
    end
    csr.tile_limit = 32'd0;
  endtask

  // A per-tile stream with one copy must not be reloaded while the tile before uses it.
  task automatic test_plain_stream();
    desc_t d;
    logic [31:0] counts;
    int loads[$];
    start_test("per-tile stream without halves");
    tile_min = 20;
    tile_max = 60;
    load_latency = 5;
    store_latency = 10;
    counts = 32'h0000_0005;  // six tiles, no reduction
    d = base_desc(8'b0000_0011, 4'b0000, counts);
    d[DW_LOAD_P]   = stream_word0(1'b1, 1'b0, 1'b0);
    d[DW_LOAD_P+3] = 32'h0001_0008;
    d[DW_LOAD_P+4] = 32'h0000_0001;
    run_layer(2, d, DESC_AREA + 40'h2800, 1'b0, 20000);
    check(fault_log.size() == 0, "layer with a plain stream completes");
    check_ordering(2, 6, counts, 4'b0000, 1'b1);
    foreach (load_log[i]) if (!load_log[i].prologue) loads.push_back(i);
    foreach (loads[k]) begin
      if (k >= 1) begin
        check(tile_log[k-1].ended > 0 && load_log[loads[k]].accepted > tile_log[k-1].ended, $sformatf(
              "plain load %0d after tile %0d ended", k, k - 1));
      end
    end
  endtask

  task automatic test_load_error();
    desc_t d;
    start_test("load error mid-layer");
    load_error_job = 4;  // prologue, then tile loads 0 to 3
    d = base_desc(8'hFF, 4'b0000, 32'h0000_0007);
    run_layer(1, d, DESC_AREA + 40'hC00, 1'b1, 20000);
    check_fault(FAULT_LOAD_ERROR, 1, DESC_AREA + 40'hC00, LOAD_ERROR_ADDR, "load error");
    check(discards == 1 && discard_ctx == 2'd1, "loads of the context discarded");
    check(tile_log.size() <= 3, "tile with the failed load never starts");
    begin
      int late;
      late = 0;
      foreach (load_log[i]) if (load_log[i].accepted > load_error_at) late++;
      check(late <= 1, $sformatf("only a load already on offer is taken after the error (%0d)", late));
    end
    check(ring_done_log.size() == 0 && layers_done == 0, "no completion for a faulted layer");
    check(load.idle && store.idle, "engines idle at the fault report");
    check_ordering(1, 8, 32'h7, 4'b0, 1'b0);
    clear_ring(1);
  endtask

  task automatic test_watchdog();
    desc_t d;
    logic [RING_IDX_W-1:0] faulted_tail;
    start_test("watchdog fault with abort");
    fault_node = 5;
    fault_tile = 1;
    tile_min = 20;
    tile_max = 30;
    d = base_desc(8'hFF, 4'b0000, 32'h0000_0005);
    // a NOP behind the layer is fetched early and must wait for the cleared fault
    put_desc(DESC_AREA + 40'hE00, d);
    push_entry(2, ENTRY_LAYER, 1'b0, DESC_AREA + 40'hE00);
    faulted_tail = head[2];
    push_entry(2, ENTRY_NOP, 1'b1, '0);
    ring_doorbell(2);
    wait_idle(20000, "watchdog layer");
    check(fault_log.size() == 1 && fault_log[0].code == FAULT_WATCHDOG, "watchdog fault reported");
    check(
        fault_log.size() != 0 && fault_log[0].ring == 2'd2 && fault_log[0].desc == DESC_AREA + 40'hE00 &&
          fault_log[0].addr == '0,
        "watchdog fault record");
    check(csr.ring_state[2] == RING_FAULTED && csr.ring_tail[2] == faulted_tail, "ring FAULTED past the layer");
    check(ring_done_log.size() == 0, "entry behind the fault not run");
    check(tile_log.size() == 2, $sformatf("no tile after the faulted one (%0d)", tile_log.size()));
    if (tile_log.size() >= 2) begin
      check(tile_log[1].aborted[5], "faulting node aborted");
      check(tile_log[1].ended > 0 && tile_log[1].ended <= fault_log[0].at, "tile flushed before the fault report");
    end
    check(node_busy == '0, "every node idle after the flush");
    check(discards == 1, "loads discarded");
    clear_ring(2);
    wait_idle(1000, "entry after the cleared fault");
    check(ring_done_log.size() == 1 && csr.ring_tail[2] == head[2] && csr.ring_state[2] == RING_IDLE,
          "entry behind the fault runs once cleared");
  endtask

  task automatic test_router_selects();
    desc_t d;
    logic [14:0] broadcast[8];
    logic [14:0] psum[8];
    start_test("router selects");
    d = base_desc(8'hFF, 4'h0, 32'h0);
    // weight 0: high bandwidth; weight 1: broadcast from node 0; psum: 1->0, 2->6, 0->7
    d[DW_ROUTE+PLANE_W1] = {8{4'b1_000}};
    d[DW_ROUTE+PLANE_I0] = '0;
    d[DW_ROUTE+PLANE_I1] = '0;
    d[DW_ROUTE+PLANE_PSUM] = '0;
    d[DW_ROUTE+PLANE_PSUM][4*0+:4] = 4'b1_001;
    d[DW_ROUTE+PLANE_PSUM][4*6+:4] = 4'b1_010;
    d[DW_ROUTE+PLANE_PSUM][4*7+:4] = 4'b1_000;
    run_layer(0, d, DESC_AREA + 40'h1000, 1'b0, 20000);
    check(fault_log.size() == 0, "routing layer runs");

    broadcast[0] = sel(SEL_NONE, SEL_LOCAL, SEL_LOCAL, SEL_NONE, SEL_LOCAL);
    broadcast[1] = sel(SEL_NONE, SEL_WEST, SEL_WEST, SEL_NONE, SEL_WEST);
    broadcast[2] = sel(SEL_NONE, SEL_WEST, SEL_WEST, SEL_NONE, SEL_WEST);
    broadcast[3] = sel(SEL_NONE, SEL_WEST, SEL_NONE, SEL_NONE, SEL_WEST);
    for (int n = 4; n < 8; n++) broadcast[n] = sel(SEL_NONE, SEL_NONE, SEL_NONE, SEL_NONE, SEL_NORTH);
    psum[0] = sel(SEL_NONE, SEL_NONE, SEL_LOCAL, SEL_NONE, SEL_EAST);
    psum[1] = sel(SEL_NONE, SEL_NONE, SEL_WEST, SEL_LOCAL, SEL_NONE);
    psum[2] = sel(SEL_NONE, SEL_LOCAL, SEL_WEST, SEL_NONE, SEL_NONE);
    psum[3] = sel(SEL_NONE, SEL_WEST, SEL_NONE, SEL_NONE, SEL_NONE);
    psum[4] = '0;
    psum[5] = '0;
    psum[6] = sel(SEL_NONE, SEL_NONE, SEL_NONE, SEL_NONE, SEL_NORTH);
    psum[7] = sel(SEL_NONE, SEL_NONE, SEL_NONE, SEL_NONE, SEL_NORTH);
    for (int n = 0; n < 8; n++) begin
      check(active[CFG_ROUTER_BASE+PLANE_W0*8+n] == 32'(sel(SEL_NONE, SEL_NONE, SEL_NONE, SEL_NONE, SEL_LOCAL)),
            $sformatf("high-bandwidth select of node %0d: %h", n, active[CFG_ROUTER_BASE+PLANE_W0*8+n]));
      check(active[CFG_ROUTER_BASE+PLANE_W1*8+n] == 32'(broadcast[n]), $sformatf(
            "broadcast select of node %0d: %h", n, active[CFG_ROUTER_BASE+PLANE_W1*8+n]));
      check(active[CFG_ROUTER_BASE+PLANE_I0*8+n] == 0, $sformatf("empty plane select of node %0d", n));
      check(active[CFG_ROUTER_BASE+PLANE_PSUM*8+n] == 32'(psum[n]), $sformatf(
            "psum select of node %0d: %h", n, active[CFG_ROUTER_BASE+PLANE_PSUM*8+n]));
    end
    for (int w = 0; w < DESC_WORDS; w++) begin
      if (active[w] != d[w]) check(1'b0, $sformatf("descriptor word %0d on the configuration bus", w));
    end
    check(active[DW_ROUTE+PLANE_W1] == d[DW_ROUTE+PLANE_W1], "descriptor words broadcast");
  endtask

  task automatic test_prefetch();
    desc_t d;
    start_test("prefetch of the next layer");
    tile_min = 40;
    tile_max = 60;
    d = base_desc(8'h0F, 4'h0, 32'h0000_0003);
    put_desc(DESC_AREA + 40'h1200, d);
    put_desc(DESC_AREA + 40'h1400, d);
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h1200);
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h1400);
    ring_doorbell(0);
    wait_idle(20000, "two layers");
    check(layers_done == 2 && fault_log.size() == 0, "two layers complete");
    check(tile_log.size() == 8, "four tiles each");
    // the second descriptor was read while the first layer's tiles ran
    check(fetch_log.size() == 6, "two entries and four descriptor reads");
    if (fetch_time.size() == 6 && tile_log.size() == 8) begin
      check(fetch_time[3] < tile_log[3].ended, "second entry read while the first layer runs");
      check(fetch_time[5] < tile_log[3].ended, "second descriptor read while the first layer runs");
      check(tile_log[4].started > tile_log[3].ended, "layers do not overlap");
    end
  endtask

  task automatic test_store_error();
    desc_t d;
    start_test("store error");
    store_error_job = 1;
    d = base_desc(8'h3C, 4'b0000, 32'h0000_0003);
    run_layer(3, d, DESC_AREA + 40'h1A00, 1'b1, 20000);
    check_fault(FAULT_STORE_ERROR, 3, DESC_AREA + 40'h1A00, STORE_ERROR_ADDR, "store error");
    check(ring_done_log.size() == 0 && layers_done == 0, "no completion after a store error");
    check(store.idle && load.idle, "engines idle at the fault report");
    clear_ring(3);
  endtask

  task automatic test_input_timeout();
    desc_t d;
    start_test("input timeout");
    load_min = 300;
    load_latency = 400;
    @(negedge clk);
    csr.watchdog_limit = 32'd50;
    d = base_desc(8'hFF, 4'b0000, 32'h0000_0003);
    run_layer(0, d, DESC_AREA + 40'h1C00, 1'b0, 20000);
    check_fault(FAULT_INPUT_TIMEOUT, 0, DESC_AREA + 40'h1C00, '0, "input timeout");
    check(tile_log.size() == 0, "no tile starts without its inputs");
    check(discards == 1, "pending loads discarded");
    foreach (load_log[i]) check(load_log[i].discarded, $sformatf("load %0d dropped by the discard", i));
    load_min = 2;
    load_latency = 20;
    csr.watchdog_limit = 32'h0001_0000;
    clear_ring(0);
  endtask

  task automatic test_priority_at_boundary();
    desc_t d;
    start_test("priority at a tile boundary");
    tile_min = 60;
    tile_max = 80;
    d = base_desc(8'hFF, 4'h0, 32'h0000_0003);
    put_desc(DESC_AREA + 40'h1E00, d);
    put_desc(DESC_AREA + 40'h2000, d);
    push_entry(1, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h1E00);
    ring_doorbell(1);
    while (tile_log.size() == 0) @(negedge clk);
    // ring 2 is fetched ahead while ring 1 runs, then ring 0 gets work
    push_entry(2, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h2000);
    ring_doorbell(2);
    while (fetch_log.size() < 6) @(negedge clk);
    repeat (20) @(negedge clk);
    push_entry(0, ENTRY_NOP, 1'b1, '0);
    ring_doorbell(0);
    wait_idle(20000, "three rings");
    check(ring_done_log.size() == 3, "three entries completed");
    if (ring_done_log.size() == 3) begin
      check(ring_done_log[0] == 0 && ring_done_log[1] == 1 && ring_done_log[2] == 2, $sformatf(
            "ring 0 preempts ring 1 and goes ahead of the fetched ring 2 entry (%0d %0d %0d)",
            ring_done_log[0],
            ring_done_log[1],
            ring_done_log[2]
            ));
    end
    check(layers_done == 2 && fault_log.size() == 0, "both layers complete");
    check(cfg_incomplete == 0, "a dropped shadow write is rewritten before its commit");
  endtask

  task automatic test_halt();
    desc_t d;
    start_test("halt during a layer");
    tile_min = 30;
    tile_max = 40;
    d = base_desc(8'hF0, 4'h0, 32'h0000_0003);
    put_desc(DESC_AREA + 40'h2200, d);
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h2200);
    push_entry(3, ENTRY_NOP, 1'b1, '0);
    ring_doorbell(3);
    while (tile_log.size() == 0) @(negedge clk);
    csr.halt = 1'b1;
    repeat (2000) @(negedge clk);
    check(layers_done == 1 && tile_log.size() == 4, "entry in progress finishes under HALT");
    check(ring_done_log.size() == 1 && csr.ring_tail[3] != head[3], "no new entry starts under HALT");
    check(csr.idle, "idle once the entry in progress finished");
    csr.halt = 1'b0;
    wait_idle(1000, "entry after HALT");
    check(ring_done_log.size() == 2 && csr.ring_tail[3] == head[3], "entry runs after HALT clears");
  endtask

  task automatic test_stream_mix();
    desc_t d;
    start_test("layer without loads");
    d = base_desc(8'h81, 4'h0, 32'h0000_0102);
    d[DW_LOAD_W] = '0;
    d[DW_LOAD_I] = '0;
    run_layer(1, d, DESC_AREA + 40'h2400, 1'b1, 20000);
    check(layers_done == 1 && fault_log.size() == 0, "layer without loads completes");
    check(load_log.size() == 0 && tile_log.size() == 6 && store_log.size() == 6, "six tiles and stores, no loads");
    check(tile_log.size() != 0 && tile_log[0].nodes == 8'h81, "tiles on nodes 0 and 7");

    start_test("layer without store or static stream");
    d = base_desc(8'h18, 4'b0010, 32'h0000_0102);
    d[DW_LOAD_W] = '0;
    d[DW_STORE] = '0;
    run_layer(1, d, DESC_AREA + 40'h2600, 1'b1, 20000);
    check(layers_done == 1 && fault_log.size() == 0, "layer without store completes");
    check(load_log.size() == 6 && tile_log.size() == 6 && store_log.size() == 0, "six loads and tiles, no store");
    foreach (load_log[i]) check(!load_log[i].prologue, "no prologue without a static stream");
    foreach (tile_log[t]) begin
      check(tile_log[t].first == (t / 3 == 0) && tile_log[t].last == (t / 3 == 1), $sformatf(
            "tile %0d reduces over level 1", t));
    end
  endtask

  task automatic test_reset_mid_operation();
    desc_t d;
    start_test("reset in mid-operation");
    tile_min = 30;
    tile_max = 50;
    d = base_desc(8'hFF, 4'h0, 32'h0000_0009);
    put_desc(DESC_AREA + 40'h1600, d);
    push_entry(1, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h1600);
    ring_doorbell(1);
    while (tile_log.size() < 3) @(negedge clk);
    repeat (7) @(negedge clk);
    rst_n = 1'b0;
    models_reset();
    host_reset();
    @(negedge clk);
    check(!fetch.req_valid && !load.job_valid && !store.job_valid && !cfg.valid, "requests low in reset");
    for (int r = 0; r < NUM_RINGS; r++) begin
      check(csr.ring_tail[r] == '0 && csr.ring_state[r] == RING_IDLE, "rings reset");
    end
    // first cycle after reset: a doorbell is already waiting
    for (int r = 0; r < NUM_RINGS; r++) csr.ring_size_log2[r] = 4'd3;
    csr.enable = 1'b1;
    start_test("activity after reset");
    push_entry(0, ENTRY_NOP, 1'b1, '0);
    csr.ring_head[0] = head[0];
    csr.doorbell[0] = 1'b1;
    rst_n = 1'b1;
    @(negedge clk);
    csr.doorbell = '0;
    wait_idle(1000, "entry after reset");
    check(csr.ring_tail[0] == 12'd1 && ring_done_log.size() == 1, "entry served after reset");
    d = base_desc(8'h03, 4'h0, 32'h0000_0001);
    run_layer(0, d, DESC_AREA + 40'h1800, 1'b1, 20000);
    check(layers_done == 1 && fault_log.size() == 0, "layer after reset completes");
  endtask

  task automatic wait_for(input int limit, input string what, ref int counter, input int target);
    int waited;
    waited = 0;
    while (counter < target && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(waited < limit, what);
  endtask

  task automatic test_signal_fence();
    desc_t d;
    int last_ack;
    logic [RING_IDX_W-1:0] signal_tail;
    start_test("SIGNAL and FENCE after the stores of their ring");
    signal_ready_percent = 20;
    d = base_desc(8'h0F, 4'h0, 32'h0000_0003);
    put_desc(DESC_AREA + 40'h2600, d);
    push_entry(1, ENTRY_LAYER, 1'b0, DESC_AREA + 40'h2600);
    push_sync(1, ENTRY_SIGNAL, 1'b1, {8'h00, 4'd9, 2'b00, 2'd2});
    push_sync(1, ENTRY_FENCE, 1'b1, '0);
    ring_doorbell(1);
    wait_idle(20000, "layer, SIGNAL and FENCE");
    check(layers_done == 1 && fault_log.size() == 0, "layer completes without fault");
    check(signal_log.size() == 1, $sformatf("one increment sent (%0d)", signal_log.size()));
    last_ack = 0;
    foreach (store_log[i]) if (store_log[i].acked > last_ack) last_ack = store_log[i].acked;
    if (signal_log.size() == 1) begin
      check(signal_log[0].dest == 2'd2 && signal_log[0].index == 4'd9, "increment destination and index");
      check(store_log.size() == 4 && signal_log[0].at > last_ack, "increment after the last B response of the ring");
    end
    check(ring_done_log.size() == 2 && ring_done_log[0] == 1 && ring_done_log[1] == 1, "RING_DONE for SIGNAL and FENCE");

    // the entry holds until the increment is taken
    signal_ready_percent = 0;
    signal_tail = csr.ring_tail[1];
    push_sync(1, ENTRY_SIGNAL, 1'b0, {8'h00, 4'd3, 2'b00, 2'd1});
    ring_doorbell(1);
    repeat (200) @(negedge clk);
    check(csr.ring_tail[1] == signal_tail && csr.ring_state[1] == RING_RUNNING && !csr.idle,
          "SIGNAL waits for the semaphore port");
    signal_ready_percent = 100;
    wait_idle(500, "SIGNAL taken");
    check(signal_log.size() == 2 && signal_log[1].index == 4'd3 && signal_log[1].dest == 2'd1, "second increment");
    signal_ready_percent = 50;
  endtask

  task automatic test_wait();
    desc_t d;
    int reads;
    int re_reads;
    logic [RING_IDX_W-1:0] wait_tail;
    start_test("WAIT blocks its ring while a lower ring runs");
    @(negedge clk);
    sem_value[5] = 8'd1;
    wait_tail = head[1];
    push_sync(1, ENTRY_WAIT, 1'b1, {8'd3, 4'd5, 4'd0});
    push_entry(1, ENTRY_NOP, 1'b1, '0);
    ring_doorbell(1);
    repeat (200) @(negedge clk);
    check(csr.ring_state[1] == RING_WAITING && csr.ring_tail[1] == wait_tail, "ring WAITING with TAIL on the WAIT");
    check(csr.idle && ring_done_log.size() == 0 && fault_log.size() == 0, "a blocked WAIT is not an entry in progress");
    check(sem_value[5] == 8'd1, "nothing subtracted while blocked");
    reads = fetch_log.size();

    d = base_desc(8'hFF, 4'h0, 32'h0000_0002);
    put_desc(DESC_AREA + 40'h2800, d);
    push_entry(2, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h2800);
    ring_doorbell(2);
    wait_for(20000, "lower ring's layer completes while ring 1 waits", layers_done, 1);
    repeat (20) @(negedge clk);
    check(csr.ring_state[1] == RING_WAITING && csr.ring_tail[1] == wait_tail, "ring 1 still WAITING");
    check(csr.ring_tail[2] == head[2] && tile_log.size() == 3, "ring 2 ran all its tiles");
    re_reads = 0;
    for (int i = reads; i < fetch_log.size(); i++) if (fetch_log[i] == entry_addr(1, int'(wait_tail))) re_reads++;
    check(re_reads == 0, "the WAIT is not read again while its count is short");

    sem_value[5] = 8'd2;
    repeat (100) @(negedge clk);
    check(csr.ring_state[1] == RING_WAITING, "still WAITING below the count");
    sem_value[5] = 8'd4;
    wait_idle(2000, "WAIT satisfied");
    check(sem_value[5] == 8'd1, $sformatf("count subtracted (%0d left)", sem_value[5]));
    check(csr.ring_tail[1] == head[1] && csr.ring_state[1] == RING_IDLE, "ring 1 runs on after the WAIT");
    check(ring_done_log.size() == 3 && ring_done_log[0] == 2 && ring_done_log[1] == 1 && ring_done_log[2] == 1,
          "RING_DONE of ring 2, then the WAIT and the NOP");
    check(fault_log.size() == 0, "no fault");

    start_test("WAIT with count 0 and on a faulted semaphore");
    push_sync(3, ENTRY_WAIT, 1'b1, {8'd0, 4'd6, 4'd0});
    ring_doorbell(3);
    wait_idle(500, "WAIT with count 0");
    check(ring_done_log.size() == 1 && csr.ring_state[3] == RING_IDLE, "count 0 completes at once");
    @(negedge clk);
    sem_bad[7]   = 1'b1;
    sem_value[7] = 8'hFF;
    push_sync(3, ENTRY_WAIT, 1'b1, {8'd1, 4'd7, 4'd0});
    ring_doorbell(3);
    wait_idle(500, "WAIT on a faulted semaphore");
    check_fault(FAULT_SEMAPHORE, 3, entry_addr(3, int'(head[3]) - 1), '0, "faulted semaphore");
    check(sem_value[7] == 8'hFF, "nothing taken from a faulted semaphore");
    clear_ring(3);
    start_test("blocked WAIT whose semaphore faults");
    sem_value[8] = 8'd0;
    push_sync(0, ENTRY_WAIT, 1'b1, {8'd2, 4'd8, 4'd0});
    push_entry(0, ENTRY_NOP, 1'b1, '0);
    ring_doorbell(0);
    repeat (100) @(negedge clk);
    check(csr.ring_state[0] == RING_WAITING, "ring 0 WAITING");
    push_entry(3, ENTRY_NOP, 1'b1, '0);
    ring_doorbell(3);
    repeat (100) @(negedge clk);
    check(csr.ring_tail[3] == head[3], "a WAITING ring 0 does not hold back ring 3");
    sem_bad[8] = 1'b1;
    repeat (300) @(negedge clk);
    check(fault_log.size() == 1 && fault_log[0].code == FAULT_SEMAPHORE && fault_log[0].ring == 2'd0,
          "blocked WAIT faults once the semaphore faults");
    check(csr.ring_state[0] == RING_FAULTED && csr.ring_tail[0] == head[0] - 1'b1, "ring 0 FAULTED past the WAIT");
    clear_ring(0);
    wait_idle(500, "entry after the WAIT fault");
    sem_bad = '0;
  endtask

  task automatic test_flush_every_node();
    desc_t d;
    desc_t e;
    start_test("flush reaches every node");
    fault_node = 1;
    fault_tile = 1;
    tile_min = 20;
    tile_max = 30;
    d = base_desc(8'h0F, 4'h0, 32'h0000_0003);
    e = base_desc(8'hF0, 4'h0, 32'h0000_0001);
    put_desc(DESC_AREA + 40'h2A00, d);
    put_desc(DESC_AREA + 40'h2C00, e);
    push_entry(2, ENTRY_LAYER, 1'b0, DESC_AREA + 40'h2A00);
    ring_doorbell(2);
    while (tile_log.size() == 0) @(negedge clk);
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h2C00);
    ring_doorbell(3);
    wait_idle(20000, "faulting layer and the next ring");
    check(fault_log.size() == 1 && fault_log[0].code == FAULT_WATCHDOG && fault_log[0].ring == 2'd2,
          "watchdog fault of ring 2");
    if (tile_log.size() >= 2) begin
      check((tile_log[1].aborted | aborted_idle) == 8'hFF,
            $sformatf("every node flushed (%b %b)", tile_log[1].aborted, aborted_idle));
      check(aborted_idle[7:4] == 4'hF, "nodes outside the mask flushed");
    end
    check(tile_log.size() == 4 && tile_log[3].nodes == 8'hF0, "next layer runs on the flushed nodes");
    check(layers_done == 1 && ring_done_log.size() == 1 && ring_done_log[0] == 3, "ring 3 completes");
    clear_ring(2);
  endtask

  // ==========================================================================
  // PREEMPTION
  // ==========================================================================
  int preempt_seen[NUM_RINGS];  // cycles each ring spent PREEMPTED

  always @(negedge clk) begin
    if (rst_n) for (int r = 0; r < NUM_RINGS; r++) if (csr.ring_state[r] == RING_PREEMPTED) preempt_seen[r]++;
  end

  function automatic int tiles_of(input int ring);
    int n;
    n = 0;
    foreach (tile_log[i]) if (tile_log[i].ring == 2'(ring)) n++;
    return n;
  endfunction

  // every tile of a ring's layer stored exactly once, halves following the tile number
  task automatic check_tiles_once(input int ring, input int tiles, input string what);
    int seen[int];
    int n;
    foreach (store_log[i]) begin
      if (store_log[i].ctx == 2'(ring) && !store_log[i].save) begin
        n = int'(store_log[i].tile[7:0]);
        seen[n] = seen.exists(n) ? seen[n] + 1 : 1;
        check(store_log[i].half == n[0], $sformatf("%s: tile %0d keeps half %0d", what, n, n % 2));
      end
    end
    check(seen.size() == tiles, $sformatf("%s: %0d of %0d tiles stored", what, seen.size(), tiles));
    foreach (seen[t]) check(seen[t] == 1, $sformatf("%s: tile %0d stored %0d times", what, t, seen[t]));
    check(tiles_of(ring) == tiles, $sformatf("%s: %0d compute tiles, no repeat", what, tiles_of(ring)));
  endtask

  task automatic test_preempt_boundary();
    desc_t d;
    desc_t e;
    int tiles_before;
    int running_end;
    int doorbell_at;
    logic [RING_IDX_W-1:0] tail3;
    start_test("preemption at a tile boundary and resume");
    foreach (preempt_seen[r]) preempt_seen[r] = 0;
    tile_min = 40;
    tile_max = 60;
    d = base_desc(8'hFF, 4'h0, 32'h0000_0007);
    e = base_desc(8'h0F, 4'h0, 32'h0000_0001);
    put_desc(DESC_AREA + 40'h3000, d);
    put_desc(DESC_AREA + 40'h3200, e);
    tail3 = head[3];
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3000);
    ring_doorbell(3);
    while (tile_log.size() < 3) @(negedge clk);
    repeat (10) @(negedge clk);
    tiles_before = tile_log.size();
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3200);
    doorbell_at = cycle;
    ring_doorbell(0);
    while (tiles_of(0) == 0) @(negedge clk);
    running_end = tile_log[tiles_before-1].ended;
    check(tiles_of(3) == tiles_before, $sformatf("no ring 3 tile starts after the doorbell (%0d)", tiles_of(3)));
    check(running_end > 0 && running_end <= tile_log[tile_log.size()-1].started, "running tile ends first");
    check(csr.ring_state[3] == RING_PREEMPTED && csr.ring_tail[3] == tail3, "ring 3 PREEMPTED, TAIL on its layer");
    check(csr.ctx_valid[3] && csr.ctx_desc[3] == DESC_AREA + 40'h3000 && csr.ctx_index[3] == tail3,
          "context record of ring 3");
    check(csr.ctx_tile[3] == 32'(tiles_before), $sformatf("next tile %0d recorded", csr.ctx_tile[3]));
    check(discards == 1 && discard_ctx == 2'd3, "ring 3 loads in flight discarded");
    check(ring_done_log.size() == 0, "no RING_DONE for the preempted layer");
    wait_idle(40000, "both layers");
    check(fault_log.size() == 0 && layers_done == 2, "both layers complete");
    check(ring_done_log.size() == 2 && ring_done_log[0] == 0 && ring_done_log[1] == 3, "ring 0 done, then ring 3");
    check(csr.ring_state[3] == RING_IDLE && !csr.ctx_valid[3], "record cleared after the resume completes");
    check(preempt_seen[3] > 0, "RING_STATE showed PREEMPTED");
    check_tiles_once(3, 8, "resumed layer");
    check_tiles_once(0, 2, "preempting layer");
    begin
      int prologues;
      prologues = 0;
      foreach (load_log[i]) if (load_log[i].ctx == 2'd3 && load_log[i].prologue) prologues++;
      check(prologues == 2, $sformatf("prologue rerun on the resume (%0d)", prologues));
    end
  endtask

  task automatic test_waiting_ring_no_preempt();
    desc_t d;
    start_test("a WAITING ring does not preempt");
    foreach (preempt_seen[r]) preempt_seen[r] = 0;
    @(negedge clk);
    sem_value[2] = 8'd0;
    push_sync(0, ENTRY_WAIT, 1'b1, {8'd1, 4'd2, 4'd0});
    ring_doorbell(0);
    repeat (100) @(negedge clk);
    check(csr.ring_state[0] == RING_WAITING, "ring 0 WAITING");
    d = base_desc(8'hFF, 4'h0, 32'h0000_0005);
    put_desc(DESC_AREA + 40'h3400, d);
    push_entry(2, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3400);
    ring_doorbell(2);
    wait_for(40000, "layer of ring 2 runs to its end", layers_done, 1);
    check(preempt_seen[2] == 0 && discards == 0, "ring 2 never gave way to the WAITING ring");
    check_tiles_once(2, 6, "ring 2 layer");

    // the peer's increment during a lower ring's layer makes ring 0 run at the next tile boundary
    start_test("WAIT satisfied while a lower ring runs");
    foreach (preempt_seen[r]) preempt_seen[r] = 0;
    push_entry(2, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3400);
    ring_doorbell(2);
    while (tile_log.size() < 2) @(negedge clk);
    sem_value[2] = 8'd1;
    wait_idle(40000, "WAIT and the resumed layer");
    check(ring_done_log.size() == 2 && ring_done_log[0] == 0 && ring_done_log[1] == 2, "WAIT completes first");
    check(preempt_seen[2] > 0 && sem_value[2] == 8'd0, "ring 2 gave way, the count was taken");
    check_tiles_once(2, 6, "ring 2 layer");
  endtask

  task automatic test_nesting();
    desc_t d;
    start_test("three rings nested");
    foreach (preempt_seen[r]) preempt_seen[r] = 0;
    tile_min = 30;
    tile_max = 40;
    d = base_desc(8'hFF, 4'h0, 32'h0000_0005);
    put_desc(DESC_AREA + 40'h3600, d);
    put_desc(DESC_AREA + 40'h3800, d);
    put_desc(DESC_AREA + 40'h3A00, d);
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3600);
    ring_doorbell(3);
    while (tiles_of(3) < 2) @(negedge clk);
    push_entry(2, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3800);
    ring_doorbell(2);
    while (tiles_of(2) < 2) @(negedge clk);
    push_entry(1, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3A00);
    ring_doorbell(1);
    while (tiles_of(1) == 0) @(negedge clk);
    check(csr.ring_state[3] == RING_PREEMPTED && csr.ring_state[2] == RING_PREEMPTED, "two contexts held");
    check(csr.ctx_valid[3] && csr.ctx_valid[2] && !csr.ctx_valid[1], "records of rings 2 and 3");
    wait_idle(60000, "three nested layers");
    check(fault_log.size() == 0 && layers_done == 3, "three layers complete");
    check(ring_done_log.size() == 3 && ring_done_log[0] == 1 && ring_done_log[1] == 2 && ring_done_log[2] == 3,
          "resumed in priority order");
    for (int r = 1; r < 4; r++) check_tiles_once(r, 6, $sformatf("ring %0d", r));
    check(csr.ctx_valid == '0, "no record left");
  endtask

  localparam logic [AXI_ADDR_W-1:0] SAVE_AREA = 40'h55_0000_0000;
  localparam int unsigned SAVE_BASE = 16;
  localparam int unsigned SAVE_WORDS = 6;  // psum writer counts 3 x 2

  function automatic int saves_of(input int ring);
    int n;
    n = 0;
    foreach (store_log[i]) if (store_log[i].save && store_log[i].ctx == 2'(ring)) n++;
    return n;
  endfunction

  // one job per node of the mask in node order, with the layout of the save area
  task automatic check_move_cfg(input cn_stream_cfg_t cfg, input int k, input int node, input string what);
    check(cfg.enable && !cfg.static_region && !cfg.streaming && cfg.elem_bytes == 16,
          $sformatf("%s %0d: plain stream of 16-byte elements", what, k));
    check(cfg.dram_base == SAVE_AREA + AXI_ADDR_W'(32 * SAVE_WORDS * k),
          $sformatf("%s %0d: area offset %0h", what, k, cfg.dram_base - SAVE_AREA));
    check(cfg.glb_base == 15'(node * 4096 + SAVE_BASE), $sformatf("%s %0d: rows of node %0d", what, k, node));
    check(cfg.count1 == 1 && cfg.count2 == 2 && cfg.count3 == SAVE_WORDS && cfg.glb_stride2 == 2048 &&
          cfg.glb_stride3 == 1 && cfg.stride2 == 16 && cfg.stride3 == 32 && cfg.extent1 == 0 && cfg.extent2 == 0,
          $sformatf("%s %0d: two banks per row, W rows", what, k));
  endtask

  // a 4 x 2 tile loop reducing over level 0 stores tiles (3, 0) and (3, 1) once each
  task automatic check_reduce_stores(input int ring, input string what);
    int stored[logic [31:0]];
    foreach (store_log[i]) begin
      if (store_log[i].ctx == 2'(ring) && !store_log[i].save) begin
        stored[store_log[i].tile] = stored.exists(store_log[i].tile) ? stored[store_log[i].tile] + 1 : 1;
      end
    end
    check(stored.size() == 2 && stored.exists(32'h0000_0003) && stored.exists(32'h0000_0103) &&
          stored[32'h0000_0003] == 1 && stored[32'h0000_0103] == 1, $sformatf("%s: each reduction stored once", what));
    check(tiles_of(ring) == 8, $sformatf("%s: %0d compute tiles, no repeat", what, tiles_of(ring)));
  endtask

  // ring 3 carries a reduction through the GLB psum region of nodes 1, 2, 5 and 6
  // over four tiles, and ring 0 has a short layer that preempts it
  task automatic put_psum_layers(input bit keep_psums = 1'b0, input logic [7:0] node_mask = 8'h66);
    desc_t d;
    tile_min = 30;
    tile_max = 40;
    csr.ring_save[3] = SAVE_AREA;
    d = base_desc(node_mask, 4'h1, 32'h0000_0103);
    d[DW_PSUM_WR]   = 32'h0000_8000 | SAVE_BASE;
    d[DW_PSUM_WR+1] = 32'h0000_0102;
    d[DW_FLAGS][27] = keep_psums;
    put_desc(DESC_AREA + 40'h3C00, d);
    put_desc(DESC_AREA + 40'h3E00, base_desc(8'h0F, 4'h0, 32'h0));
  endtask

  task automatic test_psum_save();
    int last3;
    int k;
    int restores;
    int first_restore;
    int last_restore_done;
    int resumed_tile;
    int previous_save;
    int save_overlaps;
    int restore_overlaps;
    start_test("live psums saved at the next tile boundary and restored");
    save_overlaps = 0;
    restore_overlaps = 0;
    previous_save = 0;
    foreach (preempt_seen[r]) preempt_seen[r] = 0;
    put_psum_layers();
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3C00);
    ring_doorbell(3);
    while (tiles_of(3) < 2) @(negedge clk);
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3E00);
    ring_doorbell(0);
    while (tiles_of(0) == 0) @(negedge clk);
    check(tiles_of(3) <= 3, $sformatf("ring 3 gives way inside its reduction (%0d tiles)", tiles_of(3)));
    check(csr.ctx_valid[3] && csr.ctx_saved[3] && csr.ctx_tile[3] == 32'(tiles_of(3)), "record VALID and SAVED");
    check(saves_of(3) == 4, $sformatf("one save job per node (%0d)", saves_of(3)));
    last3 = 0;
    foreach (tile_log[i]) if (tile_log[i].ring == 2'd3 && tile_log[i].ended > last3) last3 = tile_log[i].ended;
    k = 0;
    foreach (store_log[i]) begin
      if (store_log[i].save) begin
        check(store_log[i].accepted >= last3, $sformatf("save %0d after the last tile ended", k));
        check_move_cfg(store_log[i].cfg, k, k < 2 ? k + 1 : k + 3, "save");
        check(store_log[i].read > 0 && store_log[i].read <= tile_log[tile_log.size()-1].started,
              $sformatf("save %0d has read the GLB before ring 0 starts", k));
        if (k > 0 && store_log[i].accepted < store_log[previous_save].read) save_overlaps++;
        previous_save = i;
        k++;
      end
    end
    wait_idle(40000, "psum layer");
    check(fault_log.size() == 0 && layers_done == 2, "both layers complete");
    check_reduce_stores(3, "resumed psum layer");
    check(!csr.ctx_valid[3] && !csr.ctx_saved[3], "record cleared");

    // restore after the prologue and before any tile load or tile of the resume
    restores = 0;
    first_restore = -1;
    last_restore_done = 0;
    foreach (load_log[i]) begin
      if (load_log[i].restore) begin
        check(load_log[i].ctx == 2'd3 && i > 0 && load_log[i-restores-1].prologue,
              $sformatf("restore %0d follows the prologue", restores));
        check_move_cfg(load_log[i].cfg, restores, restores < 2 ? restores + 1 : restores + 3, "restore");
        if (first_restore >= 0 && load_log[i].accepted < load_log[i-1].done) restore_overlaps++;
        if (first_restore < 0) first_restore = i;
        if (load_log[i].done > last_restore_done) last_restore_done = load_log[i].done;
        restores++;
      end
    end
    check(restores == 4, $sformatf("one restore job per node (%0d)", restores));
    check(save_overlaps > 0 && restore_overlaps > 0, $sformatf(
          "node jobs issued back to back (%0d saves, %0d restores taken before the one before finished)",
          save_overlaps, restore_overlaps));
    if (first_restore > 0) begin
      foreach (load_log[i]) begin
        if (i > first_restore && !load_log[i].restore) begin
          check(load_log[i].accepted > last_restore_done, $sformatf("load %0d after the restore", i));
        end
      end
    end
    resumed_tile = -1;
    foreach (tile_log[i]) if (tile_log[i].ring == 2'd3 && tile_log[i].started > last_restore_done && resumed_tile < 0)
      resumed_tile = i;
    check(resumed_tile >= 0, "the resumed layer computes after its restore");

    start_test("psums kept in the GLB after the layer are saved too");
    foreach (preempt_seen[r]) preempt_seen[r] = 0;
    put_psum_layers(1'b1);
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3C00);
    ring_doorbell(3);
    while (tiles_of(3) < 2) @(negedge clk);
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3E00);
    ring_doorbell(0);
    wait_idle(40000, "carried psum layer");
    check(ring_done_log.size() == 2 && ring_done_log[0] == 0 && ring_done_log[1] == 3, "ring 0 completes first");
    check(saves_of(3) == 4 && preempt_seen[3] > 0, "saved and resumed");
    check_reduce_stores(3, "carried psum layer");
  endtask

  // writes of a ring that gave way hold neither SIGNAL nor FENCE of the higher ring
  task automatic test_signal_own_ring();
    int save_last_ack;
    int signal_done_at;
    int fence_done_at;
    int preempted_at;
    int running_before;
    int yielding;
    int running_after;
    int limit;
    start_test("SIGNAL and FENCE of ring 0 pass the outstanding save of ring 3");
    put_psum_layers();
    store_latency = 300;
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3C00);
    ring_doorbell(3);
    while (tiles_of(3) < 2) @(negedge clk);
    push_sync(0, ENTRY_SIGNAL, 1'b1, {8'h00, 4'd5, 2'b00, 2'd2});
    push_sync(0, ENTRY_FENCE, 1'b1, '0);
    ring_doorbell(0);
    signal_done_at = -1;
    fence_done_at  = -1;
    preempted_at   = -1;
    running_before = 0;
    yielding       = 0;
    running_after  = 0;
    limit          = 40000;
    while (preempted_at < 0 && limit > 0) begin
      @(negedge clk);
      limit--;
      if (csr.ring_done[0] && signal_done_at < 0) signal_done_at = cycle;
      else if (csr.ring_done[0]) fence_done_at = cycle;
      if (csr.ring_state[3] == RING_PREEMPTED) preempted_at = cycle;
      else if (csr.ring_state[3] == RING_YIELDING) yielding++;
      else if (csr.ring_state[3] == RING_RUNNING && yielding != 0) running_after++;
      else if (csr.ring_state[3] == RING_RUNNING) running_before++;
    end
    wait_idle(40000, "ring 3 resumes after ring 0");
    save_last_ack = -1;
    foreach (store_log[i]) if (store_log[i].save && store_log[i].acked > save_last_ack) save_last_ack = store_log[i].acked;
    check(signal_log.size() == 1 && signal_done_at >= 0 && fence_done_at > signal_done_at, "SIGNAL and FENCE complete");
    check(save_last_ack > fence_done_at, $sformatf("FENCE at %0d before the last save B response at %0d", fence_done_at,
                                                   save_last_ack));
    check(preempted_at > save_last_ack, $sformatf("ring 3 PREEMPTED at %0d, after the last save B response at %0d",
                                                  preempted_at, save_last_ack));
    check(yielding > 0 && running_after == 0, $sformatf(
          "ring 3 YIELDING for %0d cycles, then PREEMPTED without reading RUNNING", yielding));
    check(fault_log.size() == 0 && layers_done == 1, "ring 3 resumes and completes");
    store_latency = 20;
  endtask

  // Node 0 of the mask holds the first block of the save area, so its save
  // and restore jobs come first.
  task automatic test_save_node_order();
    int nodes[4] = '{0, 3, 4, 7};
    int k;
    start_test("save and restore of a mask with node 0 in node order");
    foreach (preempt_seen[r]) preempt_seen[r] = 0;
    put_psum_layers(1'b0, 8'h99);
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3C00);
    ring_doorbell(3);
    while (tiles_of(3) < 2) @(negedge clk);
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3E00);
    ring_doorbell(0);
    wait_idle(40000, "psum layer on nodes 0, 3, 4 and 7");
    check(fault_log.size() == 0 && layers_done == 2 && preempt_seen[3] > 0, "preempted, resumed and complete");

    k = 0;
    foreach (store_log[i]) begin
      if (store_log[i].save) begin
        if (k < 4) check_move_cfg(store_log[i].cfg, k, nodes[k], "save");
        k++;
      end
    end
    check(k == 4, $sformatf("one save job per node (%0d)", k));
    k = 0;
    foreach (load_log[i]) begin
      if (load_log[i].restore) begin
        if (k < 4) check_move_cfg(load_log[i].cfg, k, nodes[k], "restore");
        k++;
      end
    end
    check(k == 4, $sformatf("one restore job per node (%0d)", k));
    check_reduce_stores(3, "psum layer on nodes 0, 3, 4 and 7");
  endtask

  task automatic test_save_error();
    start_test("error on a save write faults the preempted context");
    put_psum_layers();
    store_error_job = 1;  // the second save job, no tile store comes before it
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3C00);
    ring_doorbell(3);
    while (tiles_of(3) < 2) @(negedge clk);
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3E00);
    ring_doorbell(0);
    wait_idle(40000, "save error");
    check(store_log.size() > 1 && store_log[1].save, "the failing store is a save");
    check(fault_log.size() == 1 && fault_log[0].code == FAULT_STORE_ERROR && fault_log[0].ring == 2'd3 &&
          fault_log[0].addr == STORE_ERROR_ADDR && fault_log[0].desc == DESC_AREA + 40'h3C00,
          "STORE_ERROR record of ring 3");
    check(csr.ring_state[3] == RING_FAULTED && csr.ring_tail[3] == head[3] && !csr.ctx_valid[3] &&
          !csr.ctx_saved[3], "ring 3 FAULTED past its layer, no record");
    check(layers_done == 1 && ring_done_log.size() == 1 && ring_done_log[0] == 0, "ring 0 completes");
    clear_ring(3);
  endtask

  // a second preemption before the resumed layer finishes a tile leaves the save area alone
  task automatic test_save_skip();
    logic [31:0] tile_before;
    int saves_before;
    start_test("preempted again during the restore");
    foreach (preempt_seen[r]) preempt_seen[r] = 0;
    put_psum_layers();
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3C00);
    ring_doorbell(3);
    while (tiles_of(3) < 3) @(negedge clk);
    load_min = 100;
    load_latency = 120;
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3E00);
    ring_doorbell(0);
    while (csr.ring_state[3] != RING_PREEMPTED) @(negedge clk);
    tile_before = csr.ctx_tile[3];
    saves_before = saves_of(3);
    check(saves_before == 4 && csr.ctx_saved[3], "first preemption saved");
    // ring 0 gets a second layer the moment ring 3 issues its first restore
    wait_for(40000, "ring 0 layer", layers_done, 1);
    begin
      int seen;
      seen = 0;
      while (seen == 0) begin
        @(negedge clk);
        foreach (load_log[i]) if (load_log[i].restore) seen++;
      end
    end
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3E00);
    ring_doorbell(0);
    load_min = 2;
    load_latency = 20;
    wait_for(40000, "second ring 0 layer", layers_done, 2);
    check(csr.ring_state[3] != RING_IDLE && tiles_of(3) == int'(tile_before), "ring 3 gave way during its restore");
    check(saves_of(3) == saves_before, "no second save");
    check(csr.ctx_valid[3] && csr.ctx_saved[3] && csr.ctx_tile[3] == tile_before, "record left as it was");
    wait_idle(40000, "skip rule");
    check(fault_log.size() == 0 && layers_done == 3, "three layers complete");
    check(ring_done_log.size() == 3 && ring_done_log[2] == 3, "ring 3 completes last");
    check_reduce_stores(3, "layer preempted twice");
  endtask

  // A layer that pools across row tiles gives way like any other. A resume
  // at row tile t > 0 runs row tile t - 1 again first, in its own half and
  // without its store, and the record keeps t until tile t starts.
  task automatic wait_ring3_running();
    while (csr.ring_state[3] != RING_RUNNING) @(negedge clk);
  endtask

  task automatic preempt_ring3(input logic [AXI_ADDR_W-1:0] addr);
    push_entry(0, ENTRY_LAYER, 1'b0, addr);
    ring_doorbell(0);
    while (csr.ring_state[3] != RING_PREEMPTED) @(negedge clk);
  endtask

  task automatic test_preempt_pool_rows();
    desc_t d;
    int ranks[$];
    int expected[$];
    int stored[int];
    int first_loads[$];
    int n;
    bit resumed;
    start_test("a layer pooling across row tiles resumes one row tile early");
    foreach (preempt_seen[r]) preempt_seen[r] = 0;
    tile_min = 40;
    tile_max = 60;
    load_min = 100;
    load_latency = 120;
    d = base_desc(8'h03, 4'h0, 32'h0000_0700);  // eight row tiles on level 1
    d[DW_FLAGS][3]  = 1'b1;
    d[DW_FLAGS][23] = 1'b1;
    put_desc(DESC_AREA + 40'h4800, d);
    put_desc(DESC_AREA + 40'h4A00, base_desc(8'h0F, 4'h0, 32'h1));
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4800);
    ring_doorbell(3);

    // in the prologue, before row tile 0: the resume starts at row tile 0
    wait_ring3_running();
    preempt_ring3(DESC_AREA + 40'h4A00);
    check(tiles_of(3) == 0 && csr.ctx_valid[3] && !csr.ctx_saved[3] && csr.ctx_tile[3] == 32'h0,
          $sformatf("given way before row tile 0, record %0h", csr.ctx_tile[3]));
    load_min = 2;
    load_latency = 20;

    // in row tile 1, so that the layer gives way before row tile 2
    while (tiles_of(3) < 2) @(negedge clk);
    preempt_ring3(DESC_AREA + 40'h4A00);
    check(csr.ctx_tile[3] == 32'h200, $sformatf("given way before row tile 2, record %0h", csr.ctx_tile[3]));

    // again in the prologue of the resume, before row tile 1 runs again: the record keeps row tile 2
    load_min = 100;
    load_latency = 120;
    n = tiles_of(3);
    wait_ring3_running();
    preempt_ring3(DESC_AREA + 40'h4A00);
    check(tiles_of(3) == n && csr.ctx_tile[3] == 32'h200,
          $sformatf("given way before the recomputed row tile, record %0h", csr.ctx_tile[3]));
    load_min = 2;
    load_latency = 20;

    // in row tile 6, so that the layer gives way before its last row tile
    while (tiles_of(3) < n + 6) @(negedge clk);
    preempt_ring3(DESC_AREA + 40'h4A00);
    check(csr.ctx_tile[3] == 32'h700, $sformatf("given way before the last row tile, record %0h", csr.ctx_tile[3]));
    wait_idle(40000, "layer pooling across row tiles");
    check(fault_log.size() == 0 && layers_done == 5, $sformatf("all layers complete (%0d)", layers_done));
    check(ring_done_log.size() == 1 && ring_done_log[0] == 3 && !csr.ctx_valid[3] && csr.ring_state[3] == RING_IDLE,
          "RING_DONE of ring 3 once, record cleared");

    // row tiles 0 and 1, then 1 again to 6, then 6 again and 7
    expected = '{0, 1, 1, 2, 3, 4, 5, 6, 6, 7};
    foreach (tile_log[i]) begin
      if (tile_log[i].ring == 2'd3) begin
        ranks.push_back(int'(tile_log[i].rank));
        check(tile_log[i].half == tile_log[i].rank[0], $sformatf("row tile %0d in half %0d", tile_log[i].rank,
                                                                 tile_log[i].half));
      end
    end
    check(ranks == expected, $sformatf("row tiles in order %p", ranks));
    check(tiles_done == 10 + 8, $sformatf("TILES_DONE counts the recomputed row tiles (%0d)", tiles_done));
    foreach (store_log[i]) begin
      if (store_log[i].ctx == 2'd3) begin
        n = int'(store_log[i].tile[15:8]);
        stored[n] = stored.exists(n) ? stored[n] + 1 : 1;
        check(!store_log[i].save && store_log[i].tile[7:0] == 8'd0 && store_log[i].half == n[0],
              $sformatf("row tile %0d stored from half %0d", n, store_log[i].half));
      end
    end
    check(stored.size() == 8, $sformatf("%0d of 8 row tiles stored", stored.size()));
    foreach (stored[t]) check(stored[t] == 1, $sformatf("row tile %0d stored %0d times", t, stored[t]));

    // The first tile load after each prologue of ring 3 is row tile 0, 0, 1, 1 and 6. The runs given way in
    // their prologue may have issued none.
    expected = '{0, 0, 1, 1, 6};
    first_loads = '{-1, -1, -1, -1, -1};
    n = -1;
    foreach (load_log[i]) begin
      if (load_log[i].ctx != 2'd3 || load_log[i].restore) continue;
      if (load_log[i].prologue) begin
        n++;
        resumed = 1'b1;
      end else begin
        if (resumed && n >= 0 && n < 5) first_loads[n] = int'(load_log[i].tile[15:8]);
        resumed = 1'b0;
        check(load_log[i].half == load_log[i].tile[8], $sformatf("load of row tile %0d in half %0d",
                                                                load_log[i].tile[15:8], load_log[i].half));
      end
    end
    check(n == 4, $sformatf("five prologues (%0d)", n + 1));
    foreach (expected[k]) begin
      check(first_loads[k] == expected[k] || (first_loads[k] < 0 && k inside {0, 2}),
            $sformatf("run %0d of ring 3 loads row tile %0d first, expected %0d", k, first_loads[k], expected[k]));
    end
  endtask

  // EARLY LOAD COMMIT
  function automatic bit load_of(input int ring);
    foreach (load_log[i]) if (load_log[i].ctx == 2'(ring)) return 1'b1;
    return 1'b0;
  endfunction

  // Tiles of 600 cycles outlast the entry fetch, the checks and the 168
  // configuration words of the new layer, so its loads start inside the old tile.
  task automatic test_early_commit();
    int tiles_before;
    int old_end;
    int save_read;
    int first_load;
    int first_done;
    int first_tile;
    start_test("preempting layer loads while the old tile and save finish");
    put_psum_layers();
    tile_min = 600;
    tile_max = 650;
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3C00);
    ring_doorbell(3);
    while (tiles_of(3) < 2) @(negedge clk);
    tiles_before = tile_log.size();
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3E00);
    ring_doorbell(0);
    wait_idle(60000, "early commit");
    old_end = tile_log[tiles_before-1].ended;
    save_read = -1;
    foreach (store_log[i]) if (store_log[i].save && store_log[i].read > save_read) save_read = store_log[i].read;
    first_load = -1;
    first_done = -1;
    foreach (load_log[i]) begin
      if (load_log[i].ctx == 2'd0 && first_load < 0) first_load = load_log[i].accepted;
      if (load_log[i].ctx == 2'd0 && first_done < 0) first_done = load_log[i].done;
    end
    first_tile = -1;
    foreach (tile_log[i]) if (tile_log[i].ring == 2'd0 && first_tile < 0) first_tile = tile_log[i].started;
    check(first_load > 0 && first_load < old_end, $sformatf("ring 0 load taken at %0d, before the old tile ended at %0d",
                                                            first_load, old_end));
    check(first_done > old_end && first_done > save_read, $sformatf(
          "ring 0 load done at %0d, after the old tile (%0d) and the save reads (%0d)", first_done, old_end, save_read));
    check(first_tile > first_done, "ring 0 tile after its load");
    check(fault_log.size() == 0 && layers_done == 2, "both layers complete");
    check(ring_done_log.size() == 2 && ring_done_log[0] == 0 && ring_done_log[1] == 3, "ring 0 done, then ring 3");
    check_reduce_stores(3, "layer that gave way to an early load");

    start_test("second preemption while the early loads are held");
    put_psum_layers();
    tile_min = 600;
    tile_max = 650;
    put_desc(DESC_AREA + 40'h4C00, base_desc(8'h0F, 4'h0, 32'h0000_0001));
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3C00);
    ring_doorbell(3);
    while (tiles_of(3) < 2) @(negedge clk);
    push_entry(1, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4C00);
    ring_doorbell(1);
    begin
      int limit;
      limit = 4000;
      while (!load.write_hold[1] && limit > 0) begin
        @(negedge clk);
        limit--;
      end
      check(load.write_hold[1], "ring 1 loads held");
      while (!load_of(1) && limit > 0) begin
        @(negedge clk);
        limit--;
      end
    end
    first_load = load_log.size();
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3E00);
    ring_doorbell(0);
    wait_idle(60000, "second preemption while held");
    first_done = 0;
    for (int i = 0; i < first_load; i++) begin
      if (load_log[i].ctx == 2'd1) begin
        first_done++;
        check(load_log[i].discarded, $sformatf("held ring 1 load %0d discarded", i));
      end
    end
    check(first_done > 0, "ring 1 loads were issued early");
    check(fault_log.size() == 0 && layers_done == 3, "three layers complete");
    check(ring_done_log.size() == 3 && ring_done_log[0] == 0 && ring_done_log[1] == 1 && ring_done_log[2] == 3,
          "rings 0, 1 and 3 complete in that order");
    check_tiles_once(1, 2, "ring 1 layer");
    check_reduce_stores(3, "layer preempted with a held load dropped");

    start_test("old tile faults while the early loads are held");
    put_psum_layers();
    tile_min = 600;
    tile_max = 650;
    fault_node = 1;
    fault_tile = 1;
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3C00);
    ring_doorbell(3);
    while (tiles_of(3) < 2) @(negedge clk);
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3E00);
    ring_doorbell(0);
    begin
      int limit;
      limit = 4000;
      while (!load.write_hold[0] && fault_log.size() == 0 && limit > 0) begin
        @(negedge clk);
        limit--;
      end
      check(load.write_hold[0] && fault_log.size() == 0, "ring 0 loads held before the fault");
      while (!load_of(0) && limit > 0) begin
        @(negedge clk);
        limit--;
      end
    end
    first_load = load_log.size();
    wait_idle(60000, "old fault while held");
    first_done = 0;
    for (int i = 0; i < first_load; i++) begin
      if (load_log[i].ctx == 2'd0) begin
        first_done++;
        check(load_log[i].discarded, $sformatf("held ring 0 load %0d discarded", i));
      end
    end
    check(first_done > 0, "ring 0 loads were issued early");
    check(fault_log.size() == 1 && fault_log[0].ring == 2'd3 && fault_log[0].code == FAULT_WATCHDOG,
          "ring 3 faults, ring 0 does not");
    check(csr.ring_state[3] == RING_FAULTED && !csr.ctx_valid[3], "ring 3 FAULTED with no record");
    check(layers_done == 1 && ring_done_log.size() == 1 && ring_done_log[0] == 0, "ring 0 layer completes");
    clear_ring(3);

    start_test("read error on a held load faults the new layer once it is taken");
    put_psum_layers();
    tile_min = 600;
    tile_max = 650;
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3C00);
    ring_doorbell(3);
    while (tiles_of(3) < 2) @(negedge clk);
    load_error_ctx = 0;
    load_error_at = -1;
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h3E00);
    ring_doorbell(0);
    begin
      int limit;
      limit = 8000;
      while (load_error_at < 0 && limit > 0) begin
        @(negedge clk);
        limit--;
      end
      check(load_error_at >= 0 && load.write_hold[0], "ring 0 read error while its loads are held");
      check(fault_log.size() == 0, "no fault while the old layer gives way");
    end
    wait_idle(60000, "held load error");
    check(fault_log.size() == 1 && fault_log[0].ring == 2'd0 && fault_log[0].code == FAULT_LOAD_ERROR &&
          fault_log[0].addr == LOAD_ERROR_ADDR && fault_log[0].desc == DESC_AREA + 40'h3E00,
          "LOAD_ERROR record of ring 0");
    check(tiles_of(0) == 0, "no tile of the faulted layer");
    check(csr.ring_state[0] == RING_FAULTED, "ring 0 FAULTED");
    check(layers_done == 1 && ring_done_log.size() == 1 && ring_done_log[0] == 3, "ring 3 resumes and completes");
    check_reduce_stores(3, "layer that gave way to a faulting layer");
    clear_ring(0);
  endtask

  // cycles a ring showed RUNNING while none of its entries executed
  int running_idle[NUM_RINGS];

  always @(negedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (csr.ring_state[r] == RING_RUNNING && !(u_dut.exec_valid && u_dut.exec_ring == 2'(r))) running_idle[r]++;
      end
    end
  end

  task automatic test_prologue_doorbell();
    desc_t d;
    int prologues;
    start_test("doorbell during the prologue of a lower ring");
    foreach (preempt_seen[r]) preempt_seen[r] = 0;
    foreach (running_idle[r]) running_idle[r] = 0;
    tile_min = 20;
    tile_max = 30;
    load_min = 120;
    load_latency = 160;
    d = base_desc(8'hFF, 4'h0, 32'h0000_0005);
    put_desc(DESC_AREA + 40'h4800, d);
    put_desc(DESC_AREA + 40'h4A00, base_desc(8'h0F, 4'h0, 32'h1));
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4800);
    ring_doorbell(3);
    while (load_log.size() == 0) @(negedge clk);
    repeat (20) @(negedge clk);
    check(load_log[0].prologue && load_log[0].done < 0 && tile_log.size() == 0, "ring 3 in its prologue");
    check(csr.ring_state[3] == RING_RUNNING, "ring 3 RUNNING in its prologue");
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4A00);
    ring_doorbell(0);
    load_min = 2;
    load_latency = 20;
    while (tiles_of(0) == 0) @(negedge clk);
    check(tiles_of(3) == 0, "no ring 3 tile before ring 0");
    check(preempt_seen[3] > 0, "ring 3 read PREEMPTED");
    check(csr.ctx_valid[3] && csr.ctx_tile[3] == '0, "record of ring 3 at tile 0");
    wait_idle(40000, "prologue preemption");
    check(fault_log.size() == 0 && layers_done == 2, "both layers complete");
    check(ring_done_log.size() == 2 && ring_done_log[0] == 0 && ring_done_log[1] == 3, "ring 0 done, then ring 3");
    check_tiles_once(3, 6, "resumed layer");
    prologues = 0;
    foreach (load_log[i]) if (load_log[i].ctx == 2'd3 && load_log[i].prologue) prologues++;
    check(prologues == 2, $sformatf("prologue issued again on the resume (%0d)", prologues));

    // the entry of ring 3 is dropped while it is fetched, so the ring never showed RUNNING for it
    start_test("doorbell while a lower ring's entry is fetched");
    foreach (preempt_seen[r]) preempt_seen[r] = 0;
    foreach (running_idle[r]) running_idle[r] = 0;
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4800);
    ring_doorbell(3);
    while (fetch_log.size() == 0) @(negedge clk);
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4A00);
    ring_doorbell(0);
    while (tiles_of(0) == 0) @(negedge clk);
    check(tiles_of(3) == 0 && csr.ring_state[3] != RING_RUNNING, "ring 3 not RUNNING while ring 0 runs");
    wait_idle(40000, "dropped fetch");
    check(fault_log.size() == 0 && layers_done == 2, "both layers complete");
    check(ring_done_log.size() == 2 && ring_done_log[0] == 0 && ring_done_log[1] == 3, "ring 0 done, then ring 3");
    check(preempt_seen[3] == 0, "nothing preempted");
    foreach (running_idle[r]) check(running_idle[r] == 0, $sformatf("ring %0d RUNNING only while it executes", r));
    check_tiles_once(3, 6, "ring 3 layer");
  endtask

  task automatic test_tile_aborted();
    desc_t d;
    start_test("TILE_ABORTED while a higher ring waits");
    tile_min = 150;
    tile_max = 160;
    csr.tile_limit = 100;
    d = base_desc(8'hFF, 4'h0, 32'h0000_0003);
    put_desc(DESC_AREA + 40'h4000, d);
    put_desc(DESC_AREA + 40'h4200, base_desc(8'h0F, 4'h0, 32'h0));
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4000);
    ring_doorbell(3);
    while (tile_log.size() == 0) @(negedge clk);
    repeat (20) @(negedge clk);
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4200);
    ring_doorbell(0);
    wait_idle(40000, "aborted layer and ring 0");
    check(fault_log.size() == 1 && fault_log[0].code == FAULT_TILE_ABORTED && fault_log[0].ring == 2'd3,
          "ring 3 faults with TILE_ABORTED");
    if (fault_log.size() != 0 && tile_log.size() != 0) begin
      check(fault_log[0].at >= tile_log[0].started + 100, "abort no earlier than the limit");
      check(tile_log[0].aborted == 8'hFF, "running tile flushed");
    end
    check(csr.ring_state[3] == RING_FAULTED && csr.ring_tail[3] == head[3] && !csr.ctx_valid[3],
          "ring 3 FAULTED past the layer, no context");
    check(overruns == tiles_of(0), "an aborted tile is not an overrun, ring 0's own long tile is");
    check(layers_done == 1 && ring_done_log.size() == 1 && ring_done_log[0] == 0, "ring 0 completes");
    clear_ring(3);

    // a doorbell after the tile has passed the limit aborts it at once
    start_test("TILE_ABORTED for a tile already past the limit");
    tile_min = 400;
    tile_max = 410;
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4000);
    ring_doorbell(3);
    while (tile_log.size() == 0) @(negedge clk);
    repeat (200) @(negedge clk);
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4200);
    ring_doorbell(0);
    wait_idle(40000, "late doorbell");
    check(fault_log.size() == 1 && fault_log[0].code == FAULT_TILE_ABORTED && fault_log[0].ring == 2'd3,
          "ring 3 faults with TILE_ABORTED");
    if (fault_log.size() != 0 && tile_log.size() != 0) begin
      check(fault_log[0].at < tile_log[0].started + 300, "aborted without waiting for the tile to end");
    end
    clear_ring(3);

    // a tile within the limit is never aborted
    start_test("tile within TILE_LIMIT is not aborted");
    tile_min = 60;
    tile_max = 90;
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4000);
    ring_doorbell(3);
    while (tile_log.size() == 0) @(negedge clk);
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4200);
    ring_doorbell(0);
    wait_idle(40000, "short tiles");
    check(fault_log.size() == 0 && layers_done == 2, "no fault with tiles under the limit");
    csr.tile_limit = 0;
  endtask

  task automatic test_discard_error();
    desc_t d;
    start_test("error on a discarded read faults only the preempted context");
    tile_min = 20;
    tile_max = 30;
    load_min = 150;
    load_latency = 200;
    d = base_desc(8'hFF, 4'h0, 32'h0000_0007);
    put_desc(DESC_AREA + 40'h4400, d);
    put_desc(DESC_AREA + 40'h4600, base_desc(8'h0F, 4'h0, 32'h1));
    load_error_job = 4;  // prologue, tile loads 0 to 2, then the one in flight
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4400);
    ring_doorbell(3);
    while (load_log.size() < 5) @(negedge clk);
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4600);
    ring_doorbell(0);
    load_min = 2;
    load_latency = 20;
    wait_idle(40000, "discard error");
    check(fault_log.size() == 1 && fault_log[0].code == FAULT_DISCARD_ERROR && fault_log[0].ring == 2'd3 &&
          fault_log[0].addr == LOAD_ERROR_ADDR && fault_log[0].desc == DESC_AREA + 40'h4400,
          "DISCARD_ERROR record of ring 3");
    check(csr.ring_state[3] == RING_FAULTED && csr.ring_tail[3] == head[3] && !csr.ctx_valid[3],
          "ring 3 FAULTED past its layer");
    check(layers_done == 1 && ring_done_log.size() == 1 && ring_done_log[0] == 0, "ring 0 completes");
    check_tiles_once(0, 2, "preempting layer");
    clear_ring(3);
  endtask

  // The next layer's words wait while the store group of the running layer
  // has not taken the shadow. Here that group waits for the B responses of
  // the ring 3 context that gave way.
  task automatic test_shadow_held();
    desc_t d;
    desc_t e;
    int held_from;
    int held_to;
    int second_read;
    int writes_held;
    int writes_after;
    start_test("next layer waits for the shadow held by the store group");
    tile_min = 20;
    tile_max = 30;
    store_latency = 1200;
    store_ack_min = 1000;
    d = base_desc(8'hFF, 4'h0, 32'h0000_0007);
    e = base_desc(8'h0F, 4'h0, 32'h0000_0001);
    put_desc(DESC_AREA + 40'h4800, d);
    put_desc(DESC_AREA + 40'h4A00, e);
    put_desc(DESC_AREA + 40'h4C00, e);
    push_entry(3, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4800);
    ring_doorbell(3);
    while (store_log.size() == 0) @(negedge clk);
    store_latency = 20;
    store_ack_min = 1;
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4A00);
    push_entry(0, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4C00);
    ring_doorbell(0);
    wait_idle(40000, "two ring 0 layers and the resumed ring 3 layer");
    check(fault_log.size() == 0 && layers_done == 3, "three layers complete");
    check(ring_done_log.size() == 3 && ring_done_log[0] == 0 && ring_done_log[1] == 0 && ring_done_log[2] == 3,
          "both ring 0 layers, then ring 3");
    check(cfg_incomplete == 0, "every shadow word written before each commit");
    check(compute_commit_at.size() >= 3 && store_commit_at.size() >= 3, "compute and store groups of three layers commit");
    if (compute_commit_at.size() >= 3 && store_commit_at.size() >= 3) begin
      held_from = compute_commit_at[1];
      held_to   = store_commit_at[1];
      check(held_to - held_from > 100, $sformatf("store group of the first ring 0 layer commits %0d cycles after compute",
                                                 held_to - held_from));
      second_read = -1;
      foreach (fetch_log[i]) if (fetch_log[i] == DESC_AREA + 40'h4C00 && second_read < 0) second_read = fetch_time[i];
      check(second_read > 0 && second_read < held_to, $sformatf(
            "second ring 0 descriptor read at %0d, before the store commit at %0d", second_read, held_to));
      writes_held  = 0;
      writes_after = 0;
      foreach (cfg_write_at[i]) begin
        if (cfg_write_at[i] > held_from && cfg_write_at[i] <= held_to) writes_held++;
        if (cfg_write_at[i] > held_to && cfg_write_at[i] < compute_commit_at[2]) writes_after++;
      end
      check(writes_held == 0, $sformatf("%0d shadow words written while the store group held the shadow", writes_held));
      check(writes_after == CFG_WORDS, $sformatf("%0d shadow words of the second layer after the store commit",
                                                 writes_after));
    end
    check_tiles_once(3, 8, "resumed ring 3 layer");
  endtask

  // The tile length and input wait counters stop at 2^32 - 1, where a limit
  // of the same value still matches.
  task automatic test_counters_saturate();
    desc_t d;
    int forced_at;
    start_test("tile length counter holds at its top");
    tile_min = 60;
    tile_max = 60;
    @(negedge clk);
    csr.tile_limit = 32'hFFFF_FFFF;
    d = base_desc(8'h0F, 4'h0, 32'h0000_0001);
    put_desc(DESC_AREA + 40'h4E00, d);
    push_entry(2, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h4E00);
    ring_doorbell(2);
    while (tile_log.size() == 0) @(negedge clk);
    // The counter needs 2^32 cycles to reach its top, so it is set 15 below it.
    force u_dut.u_tiles.tile_cycles = 32'hFFFF_FFF0;
    @(negedge clk);
    release u_dut.u_tiles.tile_cycles;
    wait_idle(5000, "two tiles under the top limit");
    check(fault_log.size() == 0 && layers_done == 1 && tile_log.size() == 2, "layer of two tiles completes");
    check(overruns == 1, $sformatf("the forced tile overruns and the next does not (%0d overruns)", overruns));
    csr.tile_limit = '0;

    start_test("input wait counter holds at its top");
    load_min = 300;
    load_latency = 400;
    @(negedge clk);
    csr.watchdog_limit = 32'hFFFF_FFFF;
    d = base_desc(8'hFF, 4'b0000, 32'h0000_0003);
    put_desc(DESC_AREA + 40'h5000, d);
    push_entry(1, ENTRY_LAYER, 1'b0, DESC_AREA + 40'h5000);
    ring_doorbell(1);
    while (load_log.size() == 0) @(negedge clk);
    repeat (20) @(negedge clk);
    // The counter needs 2^32 cycles to reach its top, so it is set 15 below it.
    forced_at = cycle;
    force u_dut.u_tiles.wait_cycles = 32'hFFFF_FFF0;
    @(negedge clk);
    release u_dut.u_tiles.wait_cycles;
    wait_idle(5000, "input timeout at the top limit");
    check_fault(FAULT_INPUT_TIMEOUT, 1, DESC_AREA + 40'h5000, '0, "input wait at the top limit");
    check(discards == 1 && discard_at - forced_at >= 16 && discard_at - forced_at <= 40 &&
          load_log.size() != 0 && discard_at < load_log[0].due, $sformatf(
          "loads discarded %0d cycles after the force, before the prologue load is due", discard_at - forced_at));
    check(tile_log.size() == 0, "no tile starts");
    load_min = 2;
    load_latency = 20;
    csr.watchdog_limit = 32'h0001_0000;
    clear_ring(1);
  endtask

  // A four-node build rejects a node mask that names nodes 4 to 7.
  task automatic test_small_node_mask();
    logic [7:0] masks[3];
    masks = '{8'h10, 8'h81, 8'h0F};
    start_test("node mask of a four-node build");
    small_fault_log.delete();
    @(negedge clk);
    small_rst_n = 1'b1;
    for (int c = 0; c < 3; c++) begin
      logic [AXI_ADDR_W-1:0] desc_addr;
      logic [AXI_ADDR_W-1:0] addr;
      int faults;
      int writes;
      int waited;
      desc_addr = DESC_AREA + 40'h8000 + AXI_ADDR_W'(c) * 40'h200;
      put_desc(desc_addr, base_desc(masks[c], 4'h0, 32'h0));
      addr = SMALL_RING_AREA + AXI_ADDR_W'(32 * c);
      dram[addr] = '0;
      write_word(addr, {23'b0, 1'b0, 4'b0, ENTRY_LAYER});
      write_word(addr + 4, desc_addr[31:0]);
      write_word(addr + 8, {24'b0, desc_addr[39:32]});
      faults = small_fault_log.size();
      writes = small_cfg_writes;
      @(negedge clk);
      small_csr.ring_head[0] = RING_IDX_W'(c + 1);
      waited = 0;
      while (small_fault_log.size() == faults && small_cfg_writes - writes < CFG_WORDS && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      repeat (20) @(negedge clk);
      if (c < 2) begin
        check(small_fault_log.size() == faults + 1, $sformatf("four nodes, mask %02h: one fault", masks[c]));
        if (small_fault_log.size() == faults + 1) begin
          check(small_fault_log[faults].code == FAULT_DESC_INVALID && small_fault_log[faults].ring == 2'd0 &&
                small_fault_log[faults].desc == desc_addr && small_fault_log[faults].addr == '0, $sformatf(
                "four nodes, mask %02h: DESC_INVALID record", masks[c]));
        end
        check(small_cfg_writes == writes && small_csr.ring_state[0] == RING_FAULTED &&
              small_csr.ring_tail[0] == RING_IDX_W'(c + 1), $sformatf(
              "four nodes, mask %02h: nothing broadcast, ring FAULTED past the entry", masks[c]));
        @(negedge clk);
        small_csr.ring_clear[0] = 1'b1;
        @(negedge clk);
        small_csr.ring_clear = '0;
      end else begin
        check(small_fault_log.size() == faults && small_cfg_writes - writes == CFG_WORDS,
              "four nodes, mask 0F: every shadow word broadcast without a fault");
        check(small_csr.ring_state[0] == RING_RUNNING, "four nodes, mask 0F: layer taken");
      end
    end
    @(negedge clk);
    small_rst_n = 1'b0;
  endtask

  // A higher ring's work that shows for one cycle (a blocked WAIT whose
  // semaphore is incremented and cleared in consecutive cycles) starts a
  // preemption of ring 1, and the front end then fetches the FENCE behind the
  // layer that gives way. The FENCE must still wait for that layer.
  task automatic test_fence_behind_yield();
    desc_t d;
    logic [RING_IDX_W-1:0] layer_tail;
    logic [AXI_ADDR_W-1:0] fence_addr;
    int fence_reads;
    int yielding;
    start_test("FENCE behind a layer giving way to work that vanished");
    @(negedge clk);
    sem_value[10] = 8'd0;
    push_sync(0, ENTRY_WAIT, 1'b0, {8'd1, 4'd10, 4'd0});
    ring_doorbell(0);
    repeat (100) @(negedge clk);
    check(csr.ring_state[0] == RING_WAITING, "ring 0 WAITING on semaphore 10");
    tile_min = 30;
    tile_max = 40;
    store_latency = 600;
    store_ack_min = 400;
    d = base_desc(8'hFF, 4'h0, 32'h0000_0007);
    put_desc(DESC_AREA + 40'h5200, d);
    layer_tail = head[1];
    fence_addr = entry_addr(1, int'(layer_tail) + 1);
    push_entry(1, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h5200);
    push_sync(1, ENTRY_FENCE, 1'b1, '0);
    ring_doorbell(1);
    while (store_log.size() == 0) @(negedge clk);
    repeat (5) @(negedge clk);
    fence_reads = 0;
    foreach (fetch_log[i]) if (fetch_log[i] == fence_addr) fence_reads++;
    check(fence_reads == 1, "FENCE read ahead while the layer runs");
    sem_value[10] = 8'd1;
    @(negedge clk);
    sem_value[10] = 8'd0;
    store_latency = 20;
    store_ack_min = 1;
    yielding = 0;
    repeat (3000) begin
      @(negedge clk);
      if (csr.ring_state[1] == RING_YIELDING) yielding++;
    end
    check(yielding > 0, "ring 1 gave way to the one-cycle request");
    // ring 0 still waits, so only ring 1 is awaited
    begin
      int waited;
      waited = 0;
      while (!(csr.ring_tail[1] == head[1] && csr.ring_state[1] == RING_IDLE && csr.idle) && waited < 40000) begin
        @(negedge clk);
        waited++;
      end
      check(waited < 40000, "ring 1 reaches IDLE past the FENCE");
    end
    fence_reads = 0;
    foreach (fetch_log[i]) if (fetch_log[i] == fence_addr) fence_reads++;
    check(fence_reads >= 2, $sformatf("FENCE read again after the request vanished (%0d reads)", fence_reads));
    check(fault_log.size() == 0 && layers_done == 1, $sformatf("ring 1 layer completes (%0d layers done)", layers_done));
    check(ring_done_log.size() == 2, $sformatf("two RING_DONE pulses on ring 1 (%0d seen)", ring_done_log.size()));
    check(!csr.ctx_valid[1], "no context record left on ring 1");
    check_tiles_once(1, 8, "ring 1 layer");

    // release the WAIT of ring 0
    @(negedge clk);
    sem_value[10] = 8'd1;
    wait_idle(2000, "WAIT of ring 0");
    check(csr.ring_tail[0] == head[0] && sem_value[10] == 8'd0, "WAIT of ring 0 completes");
  endtask

  // A tile whose output has one copy waits for the store of the tile before
  // it. A double-buffered output keeps the overlap of that store.
  task automatic test_one_copy_output();
    desc_t d;
    logic [31:0] counts;
    for (int c = 0; c < 3; c++) begin
      int overlapped;
      start_test($sformatf("output %0s", c == 0 ? "region without halves" : c == 1 ? "in the GLB psum region" :
                           "region with two halves"));
      tile_min = 8;
      tile_max = 16;
      load_latency = 5;
      store_latency = 120;
      counts = 32'h0000_0005;  // six tiles, each last
      d = base_desc(8'h0F, 4'h0, counts);
      if (c == 0) d[DW_PPU][13] = 1'b0;
      if (c == 1) d[DW_FLAGS][25:24] = 2'd2;
      run_layer(1, d, DESC_AREA + 40'h5800, 1'b0, 40000);
      check(fault_log.size() == 0 && layers_done == 1, "layer completes");
      check(one_copy_output(active[DW_FLAGS], active[DW_PPU]) == (c != 2), "descriptor active");
      check_ordering(1, 6, counts, 4'h0, 1'b1);
      overlapped = 0;
      for (int t = 1; t < tile_log.size() && t < store_log.size(); t++) begin
        if (store_log[t-1].read > tile_log[t].started) overlapped++;
      end
      if (c == 2) check(overlapped > 0, "a double-buffered output overlaps a tile with the store before it");
    end
    store_latency = 20;
  endtask

  // A descriptor fails at decode when a sequencer release exceeds the
  // register-file depth of the build.
  task automatic test_release_depth();
    desc_t d;
    for (int c = 0; c < 4; c++) begin
      int level;
      bit weights;
      bit over;
      level   = c < 2 ? 0 : SEQ_LEVELS - 1;
      weights = c[0];
      for (int extra = 0; extra < 2; extra++) begin
        over = extra == 1;
        start_test($sformatf("%0s release of %0d at level %0d", weights ? "weight" : "iact",
                             (weights ? WGT_DEPTH : IACT_DEPTH) + extra, level));
        d = base_desc(8'h0F, 4'h0, 32'h0);
        if (weights) d[DW_CLUSTER+11+2*level][13:8] = 6'((WGT_DEPTH + extra) % 64);
        else d[DW_CLUSTER+11+2*level][5:0] = 6'((IACT_DEPTH + extra) % 64);
        run_layer(0, d, DESC_AREA + 40'h5A00, 1'b0, 4000);
        if (over) begin
          check_fault(FAULT_DESC_INVALID, 0, DESC_AREA + 40'h5A00, '0, "release above the depth");
          check(load_log.size() == 0 && tile_log.size() == 0, "no work for a release above the depth");
          clear_ring(0);
        end else begin
          check(fault_log.size() == 0 && layers_done == 1, "release of the whole register file accepted");
        end
      end
    end
  endtask

  // Ring 0 rings its doorbell at each cycle around the start of ring 1's last
  // tile, which waits only for its load. Either that tile starts and the layer
  // completes (or, past TILE_LIMIT, faults with TILE_ABORTED), or the layer
  // gives way before it and its record names the first tile that did not start.
  task automatic test_preempt_last_tile(input logic [31:0] limit);
    desc_t d;
    int gave_way;
    int completed;
    d = base_desc(8'h0F, 4'h0, 32'h0000_0002);  // three tiles
    put_desc(DESC_AREA + 40'h5C00, d);
    put_desc(DESC_AREA + 40'h5E00, base_desc(8'h0F, 4'h0, 32'h0));
    gave_way  = 0;
    completed = 0;
    for (int offset = -6; offset <= 10; offset++) begin
      int started;  // ring 1 tiles started before it gave way
      int waited;
      bit preempted;
      logic [31:0] record;
      start_test($sformatf("doorbell %0d cycles after the last tile's load, limit %0d", offset, limit));
      foreach (preempt_seen[r]) preempt_seen[r] = 0;
      ready_percent = 100;
      tile_min      = 20;
      tile_max      = 20;
      load_min      = 4;
      load_latency  = 4;
      store_latency = 4;
      @(negedge clk);
      csr.tile_limit = limit;
      load_hold_job  = 3;  // prologue, tiles 0 and 1, then the load of tile 2
      push_entry(1, ENTRY_LAYER, 1'b1, DESC_AREA + 40'h5C00);
      ring_doorbell(1);
      waited = 0;
      while (!(tile_log.size() == 2 && tile_log[1].ended > 0 && store_log.size() == 2 && store_log[1].read > 0 &&
               load_log.size() == 4) && waited < 4000) begin
        @(negedge clk);
        waited++;
      end
      check(waited < 4000, "ring 1 waits for the load of its last tile");
      repeat (10) @(negedge clk);
      push_entry(0, ENTRY_LAYER, 1'b0, DESC_AREA + 40'h5E00);
      for (int c = -8; c <= 12; c++) begin
        if (c == 0) load_hold_job = -1;
        csr.doorbell = '0;
        if (c == offset) begin
          csr.ring_head[0] = head[0];
          csr.doorbell[0]  = 1'b1;
        end
        @(negedge clk);
      end
      csr.doorbell = '0;

      preempted = 1'b0;
      started = 0;
      record = '0;
      waited = 0;
      while (!(csr.idle && tail_caught_up()) && waited < 40000) begin
        if (csr.ring_state[1] == RING_PREEMPTED && !preempted) begin
          preempted = 1'b1;
          started   = tiles_of(1);
          record    = csr.ctx_tile[1];
        end
        @(negedge clk);
        waited++;
      end
      check(waited < 40000, "both rings finish");
      if (preempted) begin
        gave_way++;
        check(started < 3 && record == 32'(started), $sformatf(
              "record names tile %0d, the first that did not start (%0d started)", record, started));
        check(fault_log.size() == 0 && layers_done == 2, "both layers complete");
        check_tiles_once(1, 3, "resumed layer");
      end else begin
        completed++;
        check(tiles_of(1) == 3, $sformatf("every tile of ring 1 started once (%0d)", tiles_of(1)));
        if (limit == 0) begin
          check(fault_log.size() == 0 && layers_done == 2, "both layers complete");
          check_tiles_once(1, 3, "layer that completed");
        end else begin
          check(fault_log.size() == 1 && fault_log[0].code == FAULT_TILE_ABORTED && fault_log[0].ring == 2'd1,
                "last tile past the limit aborted");
          check(!csr.ctx_valid[1] && csr.ring_state[1] == RING_FAULTED, "no record for the aborted layer");
          clear_ring(1);
        end
      end
    end
    check(gave_way > 0 && completed > 0, $sformatf("the doorbells fall on both sides of the last tile's start (%0d, %0d)",
                                                   gave_way, completed));
    ready_percent = 70;
    load_min = 2;
    load_latency = 20;
    store_latency = 20;
    csr.tile_limit = 0;
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    int seed;
    passed = 0;
    failed = 0;
    cycle = 0;
    commits_load = 0;
    commits_compute = 0;
    commits_store = 0;
    cfg_incomplete = 0;
    foreach (written[a]) written[a] = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    host_reset();
    models_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    test_nop_doorbells();
    test_priority();
    test_ring_wrap();
    test_desc_fault();
    test_route_conflict();
    test_fetch_error();
    test_three_pointer();
    test_plain_stream();
    test_load_error();
    test_watchdog();
    test_router_selects();
    test_prefetch();
    test_store_error();
    test_input_timeout();
    test_priority_at_boundary();
    test_halt();
    test_stream_mix();
    test_signal_fence();
    test_wait();
    test_flush_every_node();
    test_preempt_boundary();
    test_waiting_ring_no_preempt();
    test_nesting();
    test_psum_save();
    test_save_node_order();
    test_save_skip();
    test_save_error();
    test_signal_own_ring();
    test_tile_aborted();
    test_discard_error();
    test_preempt_pool_rows();
    test_prologue_doorbell();
    test_early_commit();
    test_shadow_held();
    test_counters_saturate();
    test_small_node_mask();
    ready_percent = 100;
    test_three_pointer();
    ready_percent = 40;
    test_reset_mid_operation();
    ready_percent = 70;
    test_fence_behind_yield();
    test_one_copy_output();
    test_release_depth();
    test_preempt_last_tile(0);
    test_preempt_last_tile(10);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
