`include "cn_stop_on_fail.svh"

module tb_glb_env #(
    parameter int unsigned NODES  = 2,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output logic finished
);

  import cn_pkg::*;

  localparam int unsigned PORTS = GLB_COMPUTE_PORTS;
  localparam int unsigned BANKS = 2 * NODES;
  localparam int unsigned ROWS = GLB_BANK_ROWS;
  localparam int unsigned STATUS_DELAY = 2;
  localparam int unsigned BANK_INDEX_W = NODE_ID_W + 1;
  localparam int unsigned LINK_DEPTH = 3;  // slice queue entries per bank

  typedef logic [GLB_ROW_BITS-1:0] row_t;
  typedef logic [GLB_LANES-1:0][ECC_CODE_W-1:0] flips_t;

  typedef struct {
    int         due;
    row_t       data;
    logic [3:0] bad_lanes;  // lanes with a double error, data not compared
    logic       err;
  } port_read_t;

  typedef struct {
    logic [GLB_ROW_W-1:0] row;
    row_t                 data;
    logic [3:0]           lane_we;
  } dma_write_t;

  typedef struct {
    logic [1:0]        to_bank;
    logic [1:0]        filled;
    logic [1:0][127:0] data;
    logic [1:0][3:0]   bad_lanes;
    logic [1:0]        err;
  } dma_read_t;

  typedef struct {
    int                   id;
    logic                 second;
    logic [GLB_ROW_W-1:0] row;
  } bank_read_t;

  typedef struct {
    int                   due;
    logic                 corrected;
    logic                 uncorrectable;
    logic [GLB_ROW_W-1:0] row;
  } pulse_t;

  typedef struct {
    int                    bank;
    int                    row;
    int                    lane;
    logic [ECC_CODE_W-1:0] mask;
  } injection_t;

  typedef struct {
    int                    due;
    logic [4:0]            corrected;
    logic                  uncorrectable;
    logic [GLB_GROW_W-1:0] addr;
  } status_t;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic rst_n;

  cn_glb_dma_if dma ();
  cn_glb_status_if status ();
  cn_glb_slice_if slice_if[NODES] ();

  cn_glb_fabric #(
      .NODES(NODES)
  ) u_fabric (
      .clk   (clk),
      .rst_n (rst_n),
      .dma   (dma),
      .slice (slice_if),
      .status(status)
  );

  logic [     NODES-1:0][    PORTS-1:0]                                   p_req;
  logic [     NODES-1:0][    PORTS-1:0]                                   p_we;
  logic [     NODES-1:0][    PORTS-1:0][ GLB_LOCAL_W-1:0]                 p_addr;
  logic [     NODES-1:0][    PORTS-1:0][GLB_ROW_BITS-1:0]                 p_wdata;
  logic [     NODES-1:0][    PORTS-1:0][   GLB_LANES-1:0]                 p_lane_we;
  logic [     NODES-1:0][    PORTS-1:0]                                   p_gnt;
  logic [     NODES-1:0][    PORTS-1:0]                                   p_rvalid;
  logic [     NODES-1:0][    PORTS-1:0][GLB_ROW_BITS-1:0]                 p_rdata;
  logic [     NODES-1:0][    PORTS-1:0]                                   p_rerr;

  // DMA queue heads at the banks
  logic [     NODES-1:0][          1:0]                                   s_req;
  logic [     NODES-1:0][          1:0]                                   s_gnt;
  logic [     NODES-1:0][          1:0]                                   s_we;
  logic [     NODES-1:0][          1:0][   GLB_ROW_W-1:0]                 s_addr;
  logic [     NODES-1:0][          1:0][GLB_ROW_BITS-1:0]                 s_wdata;
  logic [     NODES-1:0][          1:0][   GLB_LANES-1:0]                 s_lane_we;
  logic [     NODES-1:0][          1:0]                                   s_corrected;
  logic [     NODES-1:0][          1:0]                                   s_uncorrectable;
  logic [     NODES-1:0][GLB_ROW_W-1:0]                                   s_ecc_row;
  logic [     NODES-1:0]                                                  s_init_done;

  // maintenance slot of every bank: sweep and scrub
  logic [     NODES-1:0][          1:0]                                   m_gnt;
  logic [     NODES-1:0][          1:0]                                   m_we;
  logic [     NODES-1:0][          1:0][   GLB_ROW_W-1:0]                 m_row;
  logic [     NODES-1:0][          1:0][GLB_ROW_BITS-1:0]                 m_wdata;
  logic [     NODES-1:0][          1:0][   GLB_LANES-1:0][ECC_CODE_W-1:0] m_stored;
  logic [     NODES-1:0]                                                  m_sweeping;

  // error injection, applied at the falling edge
  logic                                                                   inject;
  int                                                                     inject_bank;
  int                                                                     inject_lane;
  logic [ GLB_ROW_W-1:0]                                                  inject_row;
  logic [ECC_CODE_W-1:0]                                                  inject_mask;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    cn_glb_port_if ports[PORTS] ();

    cn_glb #(
        .NODE(n)
    ) u_glb (
        .clk   (clk),
        .rst_n (rst_n),
        .fabric(slice_if[n]),
        .port  (ports)
    );

    for (genvar i = 0; i < PORTS; i++) begin : g_port
      assign ports[i].req     = p_req[n][i];
      assign ports[i].we      = p_we[n][i];
      assign ports[i].addr    = p_addr[n][i];
      assign ports[i].wdata   = p_wdata[n][i];
      assign ports[i].lane_we = p_lane_we[n][i];
      assign p_gnt[n][i]      = ports[i].gnt;
      assign p_rvalid[n][i]   = ports[i].rvalid;
      assign p_rdata[n][i]    = ports[i].rdata;
      assign p_rerr[n][i]     = ports[i].rerr;
    end

    assign s_req[n]           = u_glb.dma_pending;
    assign s_gnt[n]           = u_glb.dma_gnt;
    assign s_we[n]            = u_glb.dma_we;
    assign s_corrected[n]     = slice_if[n].ecc_corrected;
    assign s_uncorrectable[n] = slice_if[n].ecc_uncorrectable;
    assign s_ecc_row[n]       = slice_if[n].ecc_row;
    assign s_init_done[n]     = slice_if[n].init_done;

    assign m_sweeping[n]      = !u_glb.init_done;

    for (genvar b = 0; b < 2; b++) begin : g_bank
      assign s_addr[n][b]    = u_glb.dma_head[b].row;
      assign s_wdata[n][b]   = u_glb.dma_head[b].data;
      assign s_lane_we[n][b] = u_glb.dma_head[b].lane_we;
      assign m_gnt[n][b]     = u_glb.bank_gnt[b][PORTS+1];
      assign m_we[n][b]      = u_glb.g_bank[b].maint_we;
      assign m_row[n][b]     = u_glb.g_bank[b].sel_row;
      assign m_wdata[n][b]   = u_glb.g_bank[b].sel_wdata;
      assign m_stored[n][b]  = u_glb.g_bank[b].stored_code;

      for (genvar l = 0; l < GLB_LANES; l++) begin : g_lane
        always @(negedge clk) begin
          if (inject && inject_bank == 2 * n + b && inject_lane == l) begin
            u_glb.g_bank[b].g_lane[l].u_ram.storage[inject_row] =
                u_glb.g_bank[b].g_lane[l].u_ram.storage[inject_row] ^ inject_mask;
          end
        end
      end
    end
  end

  // ==========================================================================
  // CHECK HELPERS
  // ==========================================================================
  int cycle;  // cycles since the end of reset

  function automatic void check(input logic ok, input string what);
    if (ok === 1'b1) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("[NODES=%0d] cycle %0d: %s", NODES, cycle, what);
      `CN_STOP_ON_FAIL(passed, failed)
    end
  endfunction

  function automatic logic row_matches(input row_t seen, input row_t expected, input logic [3:0] skip);
    for (int l = 0; l < GLB_LANES; l++) begin
      if (!skip[l] && seen[32*l+:32] !== expected[32*l+:32]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================
  row_t       mem          [      BANKS] [ROWS];
  flips_t     flips        [      BANKS] [ROWS];
  port_read_t port_expect  [NODES*PORTS] [   $];
  dma_write_t write_expect [      BANKS] [   $];
  bank_read_t read_expect  [      BANKS] [   $];
  dma_read_t  read_record  [int];
  int         read_order   [          $];
  pulse_t     pulse_expect [      BANKS] [   $];
  status_t    status_expect[          $];
  int         next_read_id;

  function automatic void model_reset();
    for (int k = 0; k < BANKS; k++) begin
      for (int r = 0; r < ROWS; r++) begin
        mem[k][r]   = '0;
        flips[k][r] = '0;
      end
      write_expect[k].delete();
      read_expect[k].delete();
      pulse_expect[k].delete();
    end
    for (int p = 0; p < NODES * PORTS; p++) port_expect[p].delete();
    read_record.delete();
    read_order.delete();
    status_expect.delete();
  endfunction

  function automatic void lane_state(input int k, input int row, output logic [3:0] single, output logic [3:0] double);
    for (int l = 0; l < GLB_LANES; l++) begin
      single[l] = $countones(flips[k][row][l]) == 1;
      double[l] = $countones(flips[k][row][l]) == 2;
    end
  endfunction

  function automatic void model_write(input int k, input int row, input row_t data, input logic [3:0] lane_we);
    for (int l = 0; l < GLB_LANES; l++) begin
      if (lane_we[l]) begin
        mem[k][row][32*l+:32] = data[32*l+:32];
        flips[k][row][l] = '0;
      end
    end
  endfunction

  // A read granted now sees every earlier write and raises its ECC pulses two cycles on.
  function automatic void model_read(input int k, input int row, output row_t data, output logic [3:0] bad);
    logic   [3:0] single;
    pulse_t       pulse;
    lane_state(k, row, single, bad);
    data                = mem[k][row];
    pulse.due           = cycle + GLB_RD_LATENCY;
    pulse.corrected     = |single;
    pulse.uncorrectable = |bad;
    pulse.row           = GLB_ROW_W'(row);
    pulse_expect[k].push_back(pulse);
  endfunction

  // ---- hardware injector and scrub ----------------------------------------------
  logic hw_armed;  // the model's view: armed and not yet fired
  int hw_bank;
  int hw_row;
  int hw_lane;
  logic [ECC_CODE_W-1:0] hw_mask;
  int hw_fired_expected;
  int hw_fired_seen;
  int scrub_writes;  // write-backs seen at the banks
  int scrub_reads;
  int scrub_corrected_seen;  // status counts
  int scrub_uncorrectable_seen;
  int scrub_passes_seen;
  int scrub_expect_corrected;  // scrub reads of rows with only single errors
  int scrub_expect_uncorrectable;
  int scrub_visits;
  logic [GLB_GROW_W-1:0] scrub_last_error;
  int scrub_read_row[BANKS];  // row of the last scrub read, or -1
  logic [ROWS-1:0] scrub_written[BANKS];
  logic [ROWS-1:0] scrub_read_seen[BANKS];
  logic [ROWS-1:0] scrub_raced[BANKS];  // written by a requester after its scrub read

  // A granted write of the armed row and lane takes the flip on top of its own data.
  function automatic void model_inject(input int k, input int row, input logic [3:0] lane_we, input int n, input int b);
    logic [38:0] code;
    if (!hw_armed || k != hw_bank || row != hw_row || !lane_we[hw_lane]) return;
    code = encode(mem[k][row][32*hw_lane+:32]) ^ hw_mask;
    check(m_stored[n][b][hw_lane] == code, $sformatf(
          "bank %0d row %0d lane %0d stored without the injected flip", k, row, hw_lane));
    flips[k][row][hw_lane] = hw_mask;
    hw_armed = 1'b0;
    hw_fired_expected++;
  endfunction

  function automatic logic [38:0] encode(input logic [31:0] data);
    localparam logic [6:0][31:0] CHECK_MASK = '{
        32'hDA691A44,
        32'hB5549522,
        32'h6CB24C91,
        32'hE38E2388,
        32'h1F81E078,
        32'h007FE007,
        32'h00001FFF
    };
    logic [38:0] code;
    code[31:0] = data;
    for (int j = 0; j < 7; j++) code[32+j] = ^(data & CHECK_MASK[j]);
    return code;
  endfunction

  // Scrub reads raise no ECC pulse towards the requesters.
  function automatic void model_read_quiet(input int k, input int row, output row_t data, output logic [3:0] bad);
    logic [3:0] single;
    lane_state(k, row, single, bad);
    data = mem[k][row];
  endfunction

  // ==========================================================================
  // STIMULUS CONTROL
  // ==========================================================================
  int compute_rate;  // percent per idle port and cycle
  int write_rate;
  int read_rate;
  int inject_rate;  // per mille
  int hot_rows;  // rows drawn from 0 .. hot_rows-1 most of the time
  logic stream_mode;  // DMA lanes walk rows of two different banks
  int stream_row;
  logic sweep_mode;  // DMA reads walk every row of every bank
  int sweep_index;
  logic first_cycle_access;
  int reset_left;
  logic release_pending;
  injection_t inject_queue[$];  // directed injections, one per cycle
  int contend_node;  // every port of this node requests contend_bank, or -1
  int contend_bank;
  int port_grants[NODES*PORTS];

  // monitor-to-driver flags
  logic [NODES-1:0][PORTS-1:0] p_granted;
  logic [1:0] wr_accepted;
  logic rd_accepted;

  // measurements
  int accepted_rows;
  int response_count;
  int first_grant_cycle;
  int corrected_seen;
  int uncorrectable_seen;
  int status_corrected_total;
  int injections;
  int dma_waits;  // cycles a DMA request lost its bank to compute
  int outside_accesses;  // DMA rows addressed beyond the instance
  int same_bank_pairs;  // DMA reads with both rows in one bank
  int write_ready_low;  // cycles the fabric held off a DMA write
  int last_write_cycle;  // acceptance of the latest DMA write
  logic write_unsettled;  // wr_idle has not risen since then
  int idle_latency;  // cycles from that acceptance to wr_idle, or -1
  int last_read_cycle;  // acceptance of the latest DMA read
  int read_latency;  // cycles from that acceptance to the latest response, or -1
  int dma_grants[BANKS];

  // DMA drive
  logic [1:0] wr_valid;
  logic [1:0][GLB_GROW_W-1:0] wr_addr;
  logic [1:0][GLB_ROW_BITS-1:0] wr_data;
  logic [1:0][GLB_LANES-1:0] wr_lane_we;
  logic rd_valid;
  logic [1:0] rd_row_valid;
  logic [1:0][GLB_GROW_W-1:0] rd_addr;

  assign dma.wr_valid     = wr_valid;
  assign dma.wr_addr      = wr_addr;
  assign dma.wr_data      = wr_data;
  assign dma.wr_lane_we   = wr_lane_we;
  assign dma.rd_valid     = rd_valid;
  assign dma.rd_row_valid = rd_row_valid;
  assign dma.rd_addr      = rd_addr;

  function automatic int chance(input int percent);
    return int'($urandom_range(99) < percent);
  endfunction

  function automatic logic [GLB_ROW_W-1:0] pick_row();
    if (hot_rows > 0 && $urandom_range(9) != 0) return GLB_ROW_W'($urandom_range(hot_rows - 1));
    return GLB_ROW_W'($urandom_range(ROWS - 1));
  endfunction

  function automatic row_t random_row();
    row_t value;
    for (int l = 0; l < GLB_LANES; l++) value[32*l+:32] = $urandom();
    return value;
  endfunction

  // Mostly nodes of the instance, sometimes one beyond it when the index allows.
  function automatic logic [GLB_GROW_W-1:0] pick_global();
    int node;
    node = $urandom_range(NODES - 1);
    if (NODES < MAX_NODES && $urandom_range(19) == 0) node = $urandom_range(MAX_NODES - 1, NODES);
    return {NODE_ID_W'(node), 1'($urandom_range(1)), pick_row()};
  endfunction

  function automatic logic [GLB_LANES-1:0] pick_lanes();
    if ($urandom_range(3) != 0) return '1;
    return GLB_LANES'($urandom_range(15));
  endfunction

  // ==========================================================================
  // DRIVER
  // ==========================================================================
  always @(negedge clk) begin
    // reset sequencing
    if (reset_left > 0) begin
      rst_n = 1'b0;
      reset_left--;
      release_pending = reset_left == 0;
    end else if (release_pending) begin
      rst_n              = 1'b1;
      release_pending    = 1'b0;
      first_cycle_access = 1'b1;
      first_grant_cycle  = -1;
    end

    // compute requesters, held until granted
    for (int n = 0; n < NODES; n++) begin
      for (int i = 0; i < PORTS; i++) begin
        if (!p_req[n][i] || p_granted[n][i]) begin
          p_req[n][i] = 1'b0;
          if (n == contend_node || chance(compute_rate) != 0) begin
            p_req[n][i]     = 1'b1;
            p_we[n][i]      = 1'($urandom_range(1));
            p_addr[n][i]    = {1'($urandom_range(1)), pick_row()};
            p_wdata[n][i]   = random_row();
            p_lane_we[n][i] = pick_lanes();
            if (n == contend_node) p_addr[n][i][GLB_BANK_BIT] = 1'(contend_bank);
          end
        end
      end
    end
    p_granted = '0;

    // DMA writes, held until accepted
    for (int l = 0; l < 2; l++) begin
      if (!rst_n) begin
        wr_valid[l] = 1'b0;
      end else if (!wr_valid[l] || wr_accepted[l]) begin
        wr_valid[l] = 1'b0;
        if (stream_mode && write_rate > 0) begin
          wr_valid[l]   = 1'b1;
          wr_addr[l]    = {NODE_ID_W'(l == 0 ? 0 : NODES - 1), 1'(l), GLB_ROW_W'(stream_row + l)};
          wr_data[l]    = random_row();
          wr_lane_we[l] = '1;
        end else if (chance(write_rate) != 0) begin
          wr_valid[l]   = 1'b1;
          wr_addr[l]    = pick_global();
          wr_data[l]    = random_row();
          wr_lane_we[l] = pick_lanes();
        end
      end
    end
    if (stream_mode && write_rate > 0 && wr_accepted[1]) stream_row = (stream_row + 2) % ROWS;
    wr_accepted = '0;

    // DMA reads, held until accepted
    if (!rst_n) begin
      rd_valid = 1'b0;
    end else if (!rd_valid || rd_accepted) begin
      rd_valid = 1'b0;
      if (sweep_mode) begin
        if (sweep_index < BANKS * ROWS) begin
          rd_valid     = 1'b1;
          rd_row_valid = 2'b11;
          for (int r = 0; r < 2; r++) begin
            int k;
            k          = (sweep_index + r) % BANKS;
            rd_addr[r] = {BANK_INDEX_W'(k), GLB_ROW_W'((sweep_index + r) / BANKS)};
          end
          sweep_index += 2;
        end
      end else if (stream_mode && read_rate > 0) begin
        rd_valid     = 1'b1;
        rd_row_valid = 2'b11;
        rd_addr[0]   = {NODE_ID_W'(0), 1'b0, GLB_ROW_W'(stream_row)};
        rd_addr[1]   = {NODE_ID_W'(NODES - 1), 1'b1, GLB_ROW_W'(stream_row)};
        stream_row   = (stream_row + 1) % ROWS;
      end else if (chance(read_rate) != 0) begin
        rd_valid     = 1'b1;
        rd_row_valid = $urandom_range(15) == 0 ? 2'($urandom_range(3)) : 2'b11;
        rd_addr[0]   = pick_global();
        rd_addr[1]   = $urandom_range(1) != 0 ? pick_global() : rd_addr[0] + 1'b1;
      end
    end
    rd_accepted = 1'b0;

    // one access presented in the first cycle after reset
    if (first_cycle_access) begin
      first_cycle_access = 1'b0;
      p_req[0][0]        = 1'b1;
      p_we[0][0]         = 1'b0;
      p_addr[0][0]       = '0;
      wr_valid[0]        = 1'b1;
      wr_addr[0]         = {NODE_ID_W'(NODES - 1), 1'b1, GLB_ROW_W'(7)};
      wr_data[0]         = random_row();
      wr_lane_we[0]      = '1;
    end
  end

  // ==========================================================================
  // MONITOR
  // ==========================================================================
  // Everything is sampled at the rising edge, grants_at_start the design updates.
  always @(posedge clk) begin
    inject <= 1'b0;
    if (!rst_n) begin
      check(p_gnt == '0 && s_gnt == '0, "grant while rst_n is low");
      model_reset();
      cycle                  = 0;
      corrected_seen         = 0;
      uncorrectable_seen     = 0;
      status_corrected_total = 0;
    end else begin
      monitor_cycle();
      cycle++;
    end
  end

  task automatic monitor_cycle();
    logic    [NODES-1:0][1:0] dma_read_grant;
    status_t                  status_now;

    // ---- initialization -------------------------------------------------------
    if (cycle >= ROWS - 2 && cycle <= ROWS + 3) begin
      for (int n = 0; n < NODES; n++) check(s_init_done[n] == (cycle >= ROWS), "slice init_done timing");
      check(status.init_done == (cycle >= ROWS + 2), "status init_done timing");
    end
    if (p_gnt[0][0] && first_grant_cycle < 0) first_grant_cycle = cycle;

    // ---- arbitration ----------------------------------------------------------
    for (int n = 0; n < NODES; n++) begin
      for (int b = 0; b < 2; b++) begin
        logic [PORTS:0] req;
        logic [PORTS:0] gnt;
        logic [PORTS:0] expected;
        for (int i = 0; i < PORTS; i++) begin
          req[i] = p_req[n][i] && (p_addr[n][i][GLB_BANK_BIT] == 1'(b));
          gnt[i] = p_gnt[n][i] && (p_addr[n][i][GLB_BANK_BIT] == 1'(b));
        end
        req[PORTS] = s_req[n][b];
        gnt[PORTS] = s_gnt[n][b];
        expected   = '0;
        if (cycle >= ROWS) begin
          for (int i = PORTS; i >= 0; i--) if (req[i]) expected = (PORTS + 1)'(1) << i;
        end
        if (req != '0 || gnt != '0)
          check(gnt == expected, $sformatf("node %0d bank %0d grant %b for requests %b", n, b, gnt, req));
        if (cycle >= ROWS && s_req[n][b] && !s_gnt[n][b]) dma_waits++;
      end
    end

    // ---- compute grants -------------------------------------------------------
    for (int n = 0; n < NODES; n++) begin
      for (int i = 0; i < PORTS; i++) begin
        if (p_gnt[n][i]) begin
          int k;
          int row;
          k   = 2 * n + int'(p_addr[n][i][GLB_BANK_BIT]);
          row = int'(p_addr[n][i][GLB_ROW_W-1:0]);
          check(p_req[n][i], "compute grant without request");
          p_granted[n][i] = 1'b1;
          port_grants[n*PORTS+i]++;
          if (p_we[n][i]) begin
            model_write(k, row, p_wdata[n][i], p_lane_we[n][i]);
            model_inject(k, row, p_lane_we[n][i], n, int'(p_addr[n][i][GLB_BANK_BIT]));
            if (scrub_read_row[k] == row) scrub_raced[k][row] = 1'b1;
          end else begin
            port_read_t e;
            e.due = cycle + GLB_RD_LATENCY;
            model_read(k, row, e.data, e.bad_lanes);
            e.err = |e.bad_lanes;
            port_expect[n*PORTS+i].push_back(e);
          end
        end
      end
    end

    // ---- DMA grants at the slices -------------------------------------------
    for (int n = 0; n < NODES; n++) begin
      for (int b = 0; b < 2; b++) begin
        int k;
        k = 2 * n + b;
        dma_read_grant[n][b] = s_gnt[n][b] && !s_we[n][b];
        if (s_gnt[n][b]) dma_grants[k]++;
        if (s_gnt[n][b] && s_we[n][b]) begin
          if (write_expect[k].size() == 0) begin
            check(1'b0, $sformatf("bank %0d wrote a DMA row never issued", k));
          end else begin
            dma_write_t w;
            w = write_expect[k].pop_front();
            check(s_addr[n][b] == w.row && s_wdata[n][b] == w.data && s_lane_we[n][b] == w.lane_we, $sformatf(
                  "bank %0d DMA write out of order or altered", k));
            model_write(k, int'(s_addr[n][b]), s_wdata[n][b], s_lane_we[n][b]);
            model_inject(k, int'(s_addr[n][b]), s_lane_we[n][b], n, b);
            if (scrub_read_row[k] == int'(s_addr[n][b])) scrub_raced[k][int'(s_addr[n][b])] = 1'b1;
          end
        end
        if (dma_read_grant[n][b]) begin
          if (read_expect[k].size() == 0) begin
            check(1'b0, $sformatf("bank %0d read a DMA row never requested", k));
          end else begin
            bank_read_t       r;
            row_t             data;
            logic       [3:0] bad;
            r = read_expect[k].pop_front();
            check(s_addr[n][b] == r.row, $sformatf("bank %0d DMA read out of order", k));
            model_read(k, int'(s_addr[n][b]), data, bad);
            read_record[r.id].data[r.second]      = data;
            read_record[r.id].bad_lanes[r.second] = bad;
            read_record[r.id].err[r.second]       = |bad;
            read_record[r.id].filled[r.second]    = 1'b1;
          end
        end
      end
    end

    // ---- maintenance slot -------------------------------------------------------------
    // A scrub write-back must carry exactly the row the model holds, so a
    // write-back over newer data shows up as a mismatch.
    for (int n = 0; n < NODES; n++) begin
      for (int b = 0; b < 2; b++) begin
        int k;
        int row;
        k   = 2 * n + b;
        row = int'(m_row[n][b]);
        if (m_gnt[n][b] && !m_sweeping[n]) begin
          if (m_we[n][b]) begin
            logic [3:0] single;
            logic [3:0] double;
            lane_state(k, row, single, double);
            check(m_wdata[n][b] === mem[k][row], $sformatf("bank %0d row %0d scrub write-back of stale data", k, row));
            check(single != '0 && double == '0, $sformatf(
                  "bank %0d row %0d scrub wrote a row without one correctable error", k, row));
            check(scrub_read_row[k] == row, $sformatf("bank %0d scrub wrote row %0d it did not read", k, row));
            model_write(k, row, m_wdata[n][b], '1);
            model_inject(k, row, '1, n, b);
            scrub_written[k][row] = 1'b1;
            scrub_writes++;
          end else begin
            row_t       data;
            logic [3:0] bad;
            model_read_quiet(k, row, data, bad);
            if (bad != '0) scrub_expect_uncorrectable++;
            else if (flips[k][row] != '0) scrub_expect_corrected++;
            scrub_read_row[k]       = row;
            scrub_read_seen[k][row] = 1'b1;
            scrub_reads++;
          end
        end
      end
    end
    if (status.inject_fired) hw_fired_seen++;
    scrub_corrected_seen += int'(status.scrub_corrected);
    scrub_uncorrectable_seen += int'(status.scrub_uncorrectable);
    if (status.scrub_uncorrectable != '0) scrub_last_error = status.scrub_error_row;
    if (status.scrub_pass) scrub_passes_seen++;

    // ---- compute read data ------------------------------------------------------
    for (int p = 0; p < NODES * PORTS; p++) begin
      int   n;
      int   i;
      logic due;
      n   = p / PORTS;
      i   = p % PORTS;
      due = port_expect[p].size() != 0 && port_expect[p][0].due == cycle;
      if (p_rvalid[n][i] || due) begin
        check(p_rvalid[n][i] && due, $sformatf(
              "node %0d port %0d read data not exactly %0d cycles after grant", n, i, GLB_RD_LATENCY));
        if (due) begin
          port_read_t e;
          e = port_expect[p].pop_front();
          if (p_rvalid[n][i]) begin
            check(row_matches(p_rdata[n][i], e.data, e.bad_lanes), $sformatf("node %0d port %0d read data", n, i));
            check(p_rerr[n][i] == e.err, $sformatf("node %0d port %0d rerr", n, i));
          end
        end
      end
    end

    // ---- ECC pulses -------------------------------------------------------------
    for (int n = 0; n < NODES; n++) begin
      logic                 row_known;
      logic [GLB_ROW_W-1:0] first_row;
      row_known = 1'b0;
      first_row = '0;
      for (int b = 0; b < 2; b++) begin
        int     k;
        pulse_t e;
        k               = 2 * n + b;
        e.corrected     = 1'b0;
        e.uncorrectable = 1'b0;
        e.row           = '0;
        if (pulse_expect[k].size() != 0 && pulse_expect[k][0].due == cycle) e = pulse_expect[k].pop_front();
        if (e.corrected || s_corrected[n][b])
          check(s_corrected[n][b] == e.corrected, $sformatf("bank %0d ecc_corrected", k));
        if (e.uncorrectable || s_uncorrectable[n][b]) begin
          check(s_uncorrectable[n][b] == e.uncorrectable, $sformatf("bank %0d ecc_uncorrectable", k));
        end
        if (e.uncorrectable && !row_known) begin
          row_known = 1'b1;
          first_row = e.row;
        end
        corrected_seen += int'(s_corrected[n][b]);
        uncorrectable_seen += int'(s_uncorrectable[n][b]);
      end
      if (row_known) check(s_ecc_row[n] == first_row, $sformatf("node %0d ecc_row", n));
    end

    // ---- status -------------------------------------------------------------------
    status_now.due = cycle + STATUS_DELAY;
    status_now.corrected = '0;
    status_now.uncorrectable = 1'b0;
    status_now.addr = '0;
    for (int k = BANKS - 1; k >= 0; k--) begin
      status_now.corrected += 5'(s_corrected[k/2][k%2]);
      if (s_uncorrectable[k/2][k%2]) begin
        status_now.uncorrectable = 1'b1;
        status_now.addr          = {BANK_INDEX_W'(k), s_ecc_row[k/2]};
      end
    end
    status_expect.push_back(status_now);
    if (status_expect[0].due == cycle) begin
      status_t e;
      e = status_expect.pop_front();
      if (e.corrected != 0 || status.ecc_corrected != 0)
        check(status.ecc_corrected == e.corrected, "status ecc_corrected");
      if (e.uncorrectable || status.ecc_uncorrectable) begin
        check(status.ecc_uncorrectable == e.uncorrectable, "status ecc_uncorrectable");
        if (e.uncorrectable) check(status.ecc_addr == e.addr, "status ecc_addr");
      end
    end
    status_corrected_total += int'(status.ecc_corrected);

    // ---- DMA accepts --------------------------------------------------------------
    check(!dma.wr_idle || write_queues_empty(), "wr_idle with a write not yet granted");
    if (dma.wr_idle && write_unsettled) begin
      write_unsettled = 1'b0;
      idle_latency    = cycle - last_write_cycle;
    end
    for (int l = 0; l < 2; l++) begin
      if (wr_valid[l] && !dma.wr_ready[l]) write_ready_low++;
      if (wr_valid[l] && dma.wr_ready[l]) begin
        wr_accepted[l] = 1'b1;
        accepted_rows++;
        last_write_cycle = cycle;
        write_unsettled  = 1'b1;
        if (int'(wr_addr[l][GLB_GROW_W-1:GLB_BANK_BIT+1]) >= NODES) outside_accesses++;
        if (int'(wr_addr[l][GLB_GROW_W-1:GLB_BANK_BIT+1]) < NODES) begin
          dma_write_t w;
          w.row     = wr_addr[l][GLB_ROW_W-1:0];
          w.data    = wr_data[l];
          w.lane_we = wr_lane_we[l];
          write_expect[int'(wr_addr[l][GLB_GROW_W-1:GLB_BANK_BIT])].push_back(w);
        end
      end
    end

    if (rd_valid && dma.rd_ready) begin
      dma_read_t rec;
      rd_accepted     = 1'b1;
      last_read_cycle = cycle;
      rec.filled      = '0;
      rec.to_bank     = '0;
      rec.data        = '0;
      rec.bad_lanes   = '0;
      rec.err         = '0;
      for (int r = 0; r < 2; r++) begin
        if (rd_row_valid[r] && int'(rd_addr[r][GLB_GROW_W-1:GLB_BANK_BIT+1]) >= NODES) outside_accesses++;
        if (rd_row_valid[r] && int'(rd_addr[r][GLB_GROW_W-1:GLB_BANK_BIT+1]) < NODES) begin
          bank_read_t br;
          rec.to_bank[r] = 1'b1;
          br.id          = next_read_id;
          br.second      = 1'(r);
          br.row         = rd_addr[r][GLB_ROW_W-1:0];
          read_expect[int'(rd_addr[r][GLB_GROW_W-1:GLB_BANK_BIT])].push_back(br);
        end else begin
          rec.filled[r] = 1'b1;
        end
      end
      if (rec.to_bank == 2'b11 && rd_addr[0][GLB_GROW_W-1:GLB_BANK_BIT] == rd_addr[1][GLB_GROW_W-1:GLB_BANK_BIT]) begin
        same_bank_pairs++;
      end
      read_record[next_read_id] = rec;
      read_order.push_back(next_read_id);
      next_read_id++;
    end

    // ---- DMA responses --------------------------------------------------------------
    if (dma.rsp_valid) begin
      response_count++;
      read_latency = cycle - last_read_cycle;
      if (read_order.size() == 0) begin
        check(1'b0, "DMA response without a request");
      end else begin
        int        id;
        dma_read_t rec;
        id  = read_order.pop_front();
        rec = read_record[id];
        read_record.delete(id);
        check(rec.filled == 2'b11, "DMA response grants_at_start its rows were read");
        for (int r = 0; r < 2; r++) begin
          check(row_matches(dma.rsp_data[r], rec.data[r], rec.bad_lanes[r]), $sformatf(
                "DMA read %0d row %0d data", id, r));
          check(dma.rsp_err[r] == rec.err[r], $sformatf("DMA read %0d row %0d error flag", id, r));
        end
      end
    end

    // ---- error injection for the next falling edge ------------------------------------
    if (inject_queue.size() != 0) begin
      apply_injection(inject_queue.pop_front());
    end else if (cycle >= ROWS && inject_rate > 0 && $urandom_range(999) < inject_rate) begin
      injection_t j;
      j.bank = $urandom_range(BANKS - 1);
      j.row  = int'(pick_row());
      j.lane = $urandom_range(GLB_LANES - 1);
      if ($countones(flips[j.bank][j.row][j.lane]) < 2) begin
        do begin
          j.mask = ECC_CODE_W'(1) << $urandom_range(ECC_CODE_W - 1);
        end while ((j.mask & flips[j.bank][j.row][j.lane]) != '0);
        apply_injection(j);
      end
    end
  endtask

  // The model takes the flip now, the storage at the next falling edge,
  // which is still ahead of any access granted in the coming cycle.
  function automatic void apply_injection(input injection_t j);
    flips[j.bank][j.row][j.lane] ^= j.mask;
    inject      <= 1'b1;
    inject_bank <= j.bank;
    inject_lane <= j.lane;
    inject_row  <= GLB_ROW_W'(j.row);
    inject_mask <= j.mask;
    injections++;
  endfunction

  function automatic logic write_queues_empty();
    for (int k = 0; k < BANKS; k++) if (write_expect[k].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic model_idle();
    if (!write_queues_empty() || read_order.size() != 0) return 1'b0;
    for (int p = 0; p < NODES * PORTS; p++) if (port_expect[p].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  task automatic traffic(input int compute, input int writes, input int reads, input int errors, input int rows);
    compute_rate = compute;
    write_rate   = writes;
    read_rate    = reads;
    inject_rate  = errors;
    hot_rows     = rows;
  endtask

  task automatic quiesce();
    int waited;
    traffic(0, 0, 0, 0, 0);
    stream_mode = 1'b0;
    sweep_mode  = 1'b0;
    waited      = 0;
    do begin
      @(negedge clk);
      waited++;
    end while ((!model_idle() || p_req != '0 || wr_valid != '0 || rd_valid || !dma.wr_idle) && waited < 5000);
    check(model_idle(), "accesses lost: expected grants or responses never came");
    check(dma.wr_idle, "wr_idle after every write was granted");
  endtask

  task automatic reset_for(input int cycles);
    reset_left = cycles;
    @(negedge clk);
    while (reset_left != 0 || release_pending || !rst_n) @(negedge clk);
    @(posedge clk);
  endtask

  task automatic port_access(input int n, input int i, input logic we, input logic [GLB_LOCAL_W-1:0] addr,
                             input row_t data);
    int grants_at_start;
    @(negedge clk);
    grants_at_start = port_grants[n*PORTS+i];
    p_req[n][i]     = 1'b1;
    p_we[n][i]      = we;
    p_addr[n][i]    = addr;
    p_wdata[n][i]   = data;
    p_lane_we[n][i] = '1;
    while (port_grants[n*PORTS+i] == grants_at_start) @(negedge clk);
  endtask

  task automatic dma_read(input logic [GLB_GROW_W-1:0] addr);
    int grants_at_start;
    @(negedge clk);
    grants_at_start = next_read_id;
    rd_valid        = 1'b1;
    rd_row_valid    = 2'b01;
    rd_addr[0]      = addr;
    rd_addr[1]      = addr;
    while (next_read_id == grants_at_start || read_order.size() != 0) @(negedge clk);
  endtask

  // Every code bit corrected through a compute port, then double errors
  // through a compute port and the DMA, each row rewritten clean afterwards.
  task automatic directed_ecc();
    int         node;
    int         bank;
    int         row;
    injection_t j;
    node = NODES - 1;
    bank = 1;
    for (int bit_index = 0; bit_index < ECC_CODE_W; bit_index++) begin
      row    = $urandom_range(ROWS - 1);
      j.bank = 2 * node + bank;
      j.row  = row;
      j.lane = bit_index % GLB_LANES;
      j.mask = ECC_CODE_W'(1) << bit_index;
      port_access(node, 2, 1'b1, {1'(bank), GLB_ROW_W'(row)}, random_row());
      inject_queue.push_back(j);
      repeat (2) @(negedge clk);
      port_access(node, 5, 1'b0, {1'(bank), GLB_ROW_W'(row)}, '0);
      dma_read({NODE_ID_W'(node), 1'(bank), GLB_ROW_W'(row)});
    end
    for (int pair = 0; pair < 16; pair++) begin
      int first;
      int second;
      row   = $urandom_range(ROWS - 1);
      first = $urandom_range(ECC_CODE_W - 1);
      do second = $urandom_range(ECC_CODE_W - 1); while (second == first);
      j.bank = 2 * node + bank;
      j.row  = row;
      j.lane = $urandom_range(GLB_LANES - 1);
      j.mask = (ECC_CODE_W'(1) << first) | (ECC_CODE_W'(1) << second);
      port_access(node, 1, 1'b1, {1'(bank), GLB_ROW_W'(row)}, random_row());
      inject_queue.push_back(j);
      repeat (2) @(negedge clk);
      port_access(node, 7, 1'b0, {1'(bank), GLB_ROW_W'(row)}, '0);
      dma_read({NODE_ID_W'(node), 1'(bank), GLB_ROW_W'(row)});
      port_access(node, 0, 1'b1, {1'(bank), GLB_ROW_W'(row)}, random_row());
    end
    quiesce();
    check(corrected_seen >= 2 * ECC_CODE_W, $sformatf("%0d corrected reads reported", corrected_seen));
    check(uncorrectable_seen >= 2 * 16, $sformatf("%0d uncorrectable reads reported", uncorrectable_seen));
  endtask

  // ==========================================================================
  // DMA LINK
  // ==========================================================================
  // Every compute port of node 0 holds bank 0 while the DMA streams into it,
  // so the slice queue and its credits fill and the fabric backs up. At a
  // flush the compute requesters finish what they hold and the DMA stops
  // issuing. Everything taken before then must reach the bank once, in
  // order, and once compute is gone the bank must take one DMA access every
  // cycle until the backlog is through. A reset instead drops every request
  // on both sides of the link at once.
  task automatic directed_link(input logic reset_in_traffic);
    int window;
    int grants_before;
    int backlog;

    quiesce();
    stream_mode  = 1'b1;
    stream_row   = 0;
    contend_node = 0;
    contend_bank = 0;
    traffic(0, 100, 100, 0, 0);
    repeat (20) @(negedge clk);
    window        = 100 + $urandom_range(100);
    grants_before = dma_grants[0];
    repeat (window) @(negedge clk);
    check(dma_grants[0] == grants_before, $sformatf(
          "%0d DMA grants while every compute port held bank 0", dma_grants[0] - grants_before));
    check(write_expect[0].size() + read_expect[0].size() > LINK_DEPTH, $sformatf(
          "only %0d DMA rows waited at bank 0 under contention", write_expect[0].size() + read_expect[0].size()));

    if (reset_in_traffic) begin
      contend_node = -1;
      traffic(0, 0, 0, 0, 0);
      stream_mode = 1'b0;
      reset_for(1 + $urandom_range(2));
      wait_init();
      quiesce();
      directed_link(1'b0);
      return;
    end

    // flush: held compute requests complete, nothing new is issued
    contend_node = -1;
    traffic(0, 0, 0, 0, 0);
    stream_mode = 1'b0;
    do begin
      @(negedge clk);
      #1;
    end while (bank_requested(
        0, 0
    ));
    backlog       = write_expect[0].size() + read_expect[0].size();
    grants_before = dma_grants[0];
    repeat (backlog) @(negedge clk);
    check(dma_grants[0] - grants_before == backlog, $sformatf(
          "bank 0 took %0d DMA accesses in the %0d cycles after compute left it", dma_grants[0] - grants_before, backlog
          ));
    quiesce();
  endtask

  function automatic logic bank_requested(input int n, input int b);
    for (int i = 0; i < PORTS; i++) begin
      if (p_req[n][i] && p_addr[n][i][GLB_BANK_BIT] == 1'(b)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // HARDWARE INJECTOR
  // ==========================================================================
  task automatic arm_injection(input int k, input int row, input int lane, input logic [ECC_CODE_W-1:0] mask);
    @(negedge clk);
    status.inject_row  = {BANK_INDEX_W'(k), GLB_ROW_W'(row)};
    status.inject_lane = 2'(lane);
    status.inject_mask = mask;
    status.inject_arm  = 1'b1;
    repeat (4) @(negedge clk);
    hw_armed = 1'b1;
    hw_bank  = k;
    hw_row   = row;
    hw_lane  = lane;
    hw_mask  = mask;
  endtask

  // The register file drops ARM a few cycles after the fired pulse.
  task automatic disarm_after_fire();
    int waited;
    waited = 0;
    while (hw_fired_seen < hw_fired_expected && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    check(hw_fired_seen == hw_fired_expected, $sformatf(
          "%0d injections fired, %0d expected", hw_fired_seen, hw_fired_expected));
    repeat (2) @(negedge clk);
    status.inject_arm = 1'b0;
    @(negedge clk);
  endtask

  task automatic directed_injector();
    int node;
    int row;
    int lane;
    int k;
    logic [ECC_CODE_W-1:0] mask;
    int reads_before;

    quiesce();
    hw_fired_expected  = 0;
    hw_fired_seen      = 0;
    corrected_seen     = 0;
    uncorrectable_seen = 0;

    // one and two flips, data and check bits, through compute and DMA writes
    for (int t = 0; t < 24; t++) begin
      int first;
      int second;
      node  = $urandom_range(NODES - 1);
      k     = 2 * node + $urandom_range(1);
      row   = $urandom_range(ROWS - 1);
      lane  = $urandom_range(GLB_LANES - 1);
      first = (t % 3 == 0) ? 32 + $urandom_range(6) : $urandom_range(31);
      mask  = ECC_CODE_W'(1) << first;
      if (t % 2 == 1) begin
        do second = $urandom_range(ECC_CODE_W - 1); while (second == first);
        mask |= ECC_CODE_W'(1) << second;
      end
      arm_injection(k, row, lane, mask);

      // a write without the chosen lane leaves the injector armed
      port_access_lanes(node, 3, 1'b1, {1'(k % 2), GLB_ROW_W'(row)}, random_row(), ~(4'(1) << lane));
      check(hw_armed, "a write without the chosen lane fired the injector");

      // the firing write, then a second write in the same cycles ARM is still high
      if (t % 4 < 2) port_access(node, 6, 1'b1, {1'(k % 2), GLB_ROW_W'(row)}, random_row());
      else dma_write({NODE_ID_W'(node), 1'(k % 2), GLB_ROW_W'(row)}, random_row(), '1);
      check(!hw_armed, "the armed write did not fire");
      if (t % 4 == 3) begin
        int other;
        other = (row + 1) % ROWS;
        port_access(node, 1, 1'b1, {1'(k % 2), GLB_ROW_W'(other)}, random_row());
        port_access(node, 2, 1'b1, {1'(k % 2), GLB_ROW_W'(row)}, random_row());
        port_access(node, 2, 1'b1, {1'(k % 2), GLB_ROW_W'(row)}, random_row());
        port_access(node, 4, 1'b0, {1'(k % 2), GLB_ROW_W'(row)}, '0);
        check(flips[k][row] == '0, "a later write cleared the model, the design must agree");
      end
      disarm_after_fire();

      // read back: one flip corrected, two detected
      reads_before = corrected_seen + uncorrectable_seen;
      port_access(node, 5, 1'b0, {1'(k % 2), GLB_ROW_W'(row)}, '0);
      dma_read({NODE_ID_W'(node), 1'(k % 2), GLB_ROW_W'(row)});
      repeat (4) @(negedge clk);
      if (t % 4 != 3) check(corrected_seen + uncorrectable_seen == reads_before + 2, "injected error not reported");
      port_access(node, 0, 1'b1, {1'(k % 2), GLB_ROW_W'(row)}, random_row());
    end

    // ARM dropped before any write: nothing fires
    arm_injection(1, 5, 0, 39'h3);
    @(negedge clk);
    status.inject_arm = 1'b0;
    hw_armed = 1'b0;
    repeat (3) @(negedge clk);
    port_access(0, 6, 1'b1, {1'b1, GLB_ROW_W'(5)}, random_row());
    repeat (8) @(negedge clk);
    check(hw_fired_seen == hw_fired_expected, "a disarmed injector fired");
    quiesce();
  endtask

  // ==========================================================================
  // SCRUB
  // ==========================================================================
  task automatic scrub_clear_records();
    for (int k = 0; k < BANKS; k++) begin
      scrub_read_row[k]  = -1;
      scrub_written[k]   = '0;
      scrub_read_seen[k] = '0;
      scrub_raced[k]     = '0;
    end
    scrub_writes               = 0;
    scrub_reads                = 0;
    scrub_corrected_seen       = 0;
    scrub_uncorrectable_seen   = 0;
    scrub_passes_seen          = 0;
    scrub_expect_corrected     = 0;
    scrub_expect_uncorrectable = 0;
    scrub_last_error           = '0;
  endtask

  function automatic void backdoor_flip(input int k, input int row, input int lane, input logic [ECC_CODE_W-1:0] mask);
    injection_t j;
    j.bank = k;
    j.row  = row;
    j.lane = lane;
    j.mask = mask;
    inject_queue.push_back(j);
  endfunction

  task automatic wait_scrub_row(input int row);
    int waited;
    waited = 0;
    while (int'(status.scrub_row) < row && waited < 200000) begin
      @(negedge clk);
      waited++;
    end
    check(int'(status.scrub_row) >= row, $sformatf("scrub never reached row %0d", row));
  endtask

  // A requester keeps the bank busy while a corrected row waits for its
  // write-back, then overwrites that row, so the write-back must be dropped.
  task automatic directed_scrub_blocked();
    logic [10:0] paused_row;
    int          blocked_row;
    int          k;
    int          b;

    for (int n = 0; n < NODES; n++) begin
      b = n % 2;
      k = 2 * n + b;

      @(negedge clk);
      status.scrub_enable = 1'b0;
      repeat (40) @(negedge clk);
      paused_row  = status.scrub_row;
      blocked_row = int'(paused_row) + 3;
      backdoor_flip(k, blocked_row, 1, ECC_CODE_W'(1) << (5 + n));
      repeat (3) @(negedge clk);
      status.scrub_enable = 1'b1;
      while (!(m_gnt[n][b] && !m_we[n][b] && int'(m_row[n][b]) == blocked_row)) @(posedge clk);

      // reads of another row hold the maintenance slot off
      repeat (8) begin
        @(negedge clk);
        #1;
        p_req[n][4]     = 1'b1;
        p_we[n][4]      = 1'b0;
        p_addr[n][4]    = {1'(b), GLB_ROW_W'(blocked_row + 40)};
        p_lane_we[n][4] = '1;
      end
      check(!scrub_written[k][blocked_row], $sformatf(
            "bank %0d row %0d written back while the bank was busy", k, blocked_row));

      @(negedge clk);
      #1;
      p_req[n][4]     = 1'b1;
      p_we[n][4]      = 1'b1;
      p_addr[n][4]    = {1'(b), GLB_ROW_W'(blocked_row)};
      p_wdata[n][4]   = random_row();
      p_lane_we[n][4] = 4'b0001;
      @(negedge clk);
      #1;
      p_req[n][4] = 1'b0;

      wait_scrub_row(blocked_row + 2);
      check(!scrub_written[k][blocked_row], $sformatf("bank %0d row %0d written back over a newer write", k, blocked_row
            ));
      begin
        logic [3:0] single;
        logic [3:0] double;
        lane_state(k, blocked_row, single, double);
        check(single == 4'b0010 && double == '0, $sformatf(
              "bank %0d row %0d lost its single error without a write-back", k, blocked_row));
      end
    end
  endtask

  task automatic directed_scrub(input logic full_pass);
    int singles;
    int doubles;
    int race_k;
    int race_row;
    int race_lane;
    int write_k;
    logic [10:0] paused_row;
    int reads_paused;

    quiesce();
    scrub_clear_records();
    status.scrub_interval = 24'd3;  // acts as 16
    singles = 0;
    doubles = 0;

    // Single errors in rows 64 to 119 of every bank and doubles in rows 120
    // to 123. Traffic mostly uses rows 0 to 63 of the same banks, so the
    // scrub competes for every bank while most errors survive until it comes.
    for (int k = 0; k < BANKS; k++) begin
      for (int row = 64; row < 120; row += 4 + (k % 3)) begin
        backdoor_flip(k, row, $urandom_range(GLB_LANES - 1), ECC_CODE_W'(1) << $urandom_range(ECC_CODE_W - 1));
        singles++;
      end
      backdoor_flip(k, 120 + k % 4, k % GLB_LANES, ECC_CODE_W'(3) << (k % 30));
      doubles++;
    end
    repeat (inject_queue.size() + 2) @(negedge clk);

    status.scrub_enable = 1'b1;
    traffic(6, 20, 20, 0, 64);
    wait_scrub_row(130);
    traffic(0, 0, 0, 0, 0);
    quiesce();
    check(scrub_uncorrectable_seen == scrub_expect_uncorrectable && scrub_expect_uncorrectable > doubles / 2, $sformatf(
          "%0d uncorrectable rows reported, %0d read by the scrub, %0d injected",
          scrub_uncorrectable_seen,
          scrub_expect_uncorrectable,
          doubles
          ));
    check(scrub_corrected_seen == scrub_writes && scrub_writes <= scrub_expect_corrected && scrub_writes > singles / 2,
          $sformatf(
          "%0d write-backs, %0d reported, %0d rows read with single errors, %0d injected",
          scrub_writes,
          scrub_corrected_seen,
          scrub_expect_corrected,
          singles
          ));
    check(scrub_last_error[GLB_ROW_W-1:0] >= GLB_ROW_W'(120) && scrub_last_error[GLB_ROW_W-1:0] <= GLB_ROW_W'(123),
          $sformatf("scrub error row %h is not a double-error row", scrub_last_error));
    for (int k = 0; k < BANKS; k++) begin
      for (int row = 0; row < 130; row++) begin
        logic [3:0] single;
        logic [3:0] double;
        check(scrub_read_seen[k][row], $sformatf("bank %0d row %0d never read by the scrub", k, row));
        lane_state(k, row, single, double);
        check(single == '0 || scrub_raced[k][row], $sformatf(
              "bank %0d row %0d still holds a single error after the scrub", k, row));
      end
    end

    // pause: the visit in progress ends and the row holds
    @(negedge clk);
    status.scrub_enable = 1'b0;
    repeat (40) @(negedge clk);
    check(!status.scrub_visit, "visit still open after the pause");
    paused_row   = status.scrub_row;
    reads_paused = scrub_reads;
    repeat (200) @(negedge clk);
    check(status.scrub_row == paused_row && scrub_reads == reads_paused, "scrub moved while paused");

    // race: a compute write of other lanes lands between the scrub read and its write-back
    race_k    = 1;
    race_row  = int'(paused_row) + 3;
    race_lane = 2;
    write_k   = race_k;
    backdoor_flip(race_k, race_row, race_lane, ECC_CODE_W'(1) << 7);
    repeat (3) @(negedge clk);
    status.scrub_enable = 1'b1;
    check(int'(status.scrub_row) == int'(paused_row) || int'(status.scrub_row) == int'(paused_row) + 1,
          "scrub resumed at its row");
    while (!(m_gnt[race_k/2][race_k%2] && !m_we[race_k/2][race_k%2] && int'(m_row[race_k/2][race_k%2]) == race_row))
      @(posedge clk);
    @(negedge clk);
    p_req[race_k/2][4]     = 1'b1;
    p_we[race_k/2][4]      = 1'b1;
    p_addr[race_k/2][4]    = {1'(race_k % 2), GLB_ROW_W'(race_row)};
    p_wdata[race_k/2][4]   = random_row();
    p_lane_we[race_k/2][4] = 4'b0001;
    @(negedge clk);
    p_req[race_k/2][4] = 1'b0;
    wait_scrub_row(race_row + 2);
    check(!scrub_written[race_k][race_row], "scrub wrote back over a newer write");
    begin
      logic [3:0] single;
      logic [3:0] double;
      lane_state(race_k, race_row, single, double);
      check(single == 4'(1 << race_lane), "the raced row keeps its single error for the next pass");
    end

    // the next pass corrects the raced row
    if (full_pass) begin
      wait_scrub_row(ROWS - 1);
      while (status.scrub_row != GLB_ROW_W'(race_row + 2)) @(negedge clk);
      check(scrub_written[race_k][race_row], "raced row not corrected on the next pass");
      check(scrub_passes_seen == 1, $sformatf("%0d passes reported", scrub_passes_seen));
    end

    directed_scrub_blocked();

    // reset in mid-walk: the walk restarts at row 0 after the sweep, never during it
    status.scrub_enable = 1'b1;
    wait_scrub_row(int'(status.scrub_row) + 2);
    scrub_clear_records();
    fork
      reset_for(2);
      begin
        int visits_in_sweep;
        visits_in_sweep = 0;
        @(negedge clk);
        while (!rst_n) @(negedge clk);
        while (!status.init_done) begin
          if (status.scrub_visit || status.scrub_row != '0) visits_in_sweep++;
          @(negedge clk);
        end
        check(visits_in_sweep == 0, "scrub ran during the sweep or kept its row through reset");
      end
    join
    wait_init();
    backdoor_flip(6 % BANKS, 2, 1, ECC_CODE_W'(1) << 33);
    repeat (3) @(negedge clk);
    check(int'(status.scrub_row) < 2, "scrub did not restart at row 0 after reset");
    wait_scrub_row(5);
    check(scrub_written[6%BANKS][2], "scrub after reset did not correct row 2");
    status.scrub_enable = 1'b0;
    repeat (40) @(negedge clk);
    quiesce();
  endtask

  task automatic port_access_lanes(input int n, input int i, input logic we, input logic [GLB_LOCAL_W-1:0] addr,
                                   input row_t data, input logic [3:0] lanes);
    int grants_at_start;
    @(negedge clk);
    grants_at_start = port_grants[n*PORTS+i];
    p_req[n][i]     = 1'b1;
    p_we[n][i]      = we;
    p_addr[n][i]    = addr;
    p_wdata[n][i]   = data;
    p_lane_we[n][i] = lanes;
    while (port_grants[n*PORTS+i] == grants_at_start) @(negedge clk);
  endtask

  task automatic dma_write(input logic [GLB_GROW_W-1:0] addr, input row_t data, input logic [3:0] lanes);
    int accepted_at_start;
    @(negedge clk);
    accepted_at_start = accepted_rows;
    wr_valid[0]       = 1'b1;
    wr_addr[0]        = addr;
    wr_data[0]        = data;
    wr_lane_we[0]     = lanes;
    while (accepted_rows == accepted_at_start) @(negedge clk);
    while (!write_queues_empty()) @(negedge clk);
  endtask

  // ==========================================================================
  // WRITE COMPLETION
  // ==========================================================================
  // A load ends when wr_idle rises after its last write, so the cycles from
  // the acceptance of the last write of a burst to wr_idle are timed with no
  // compute traffic. The limit of 4 is the latency of the unregistered link
  // that the stated performance figures were measured with.
  localparam int WR_IDLE_LATENCY = 4;

  int idle_latency_max;

  task automatic directed_write_idle();
    idle_latency_max = 0;
    for (int burst = 0; burst < 6; burst++) begin
      quiesce();
      idle_latency = -1;
      if (burst == 0) begin
        dma_write({NODE_ID_W'($urandom_range(NODES - 1)), 1'($urandom_range(1)), pick_row()}, random_row(), '1);
      end else begin
        stream_mode = 1'b1;
        stream_row  = $urandom_range(ROWS - 1);
        traffic(0, 100, 0, 0, 0);
        repeat (burst == 1 ? 1 : 2 + $urandom_range(40)) @(negedge clk);
        traffic(0, 0, 0, 0, 0);
        stream_mode = 1'b0;
      end
      quiesce();
      @(negedge clk);  // the monitor samples wr_idle a cycle after quiesce sees it
      check(idle_latency >= 0 && idle_latency <= WR_IDLE_LATENCY, $sformatf(
            "wr_idle %0d cycles after the last write of burst %0d, at most %0d allowed", idle_latency, burst,
            WR_IDLE_LATENCY));
      idle_latency_max = idle_latency > idle_latency_max ? idle_latency : idle_latency_max;
    end
  endtask

  // ==========================================================================
  // READ LATENCY
  // ==========================================================================
  // A store waits for the data of every DMA read, so the cycles from the
  // acceptance of a lone read to its response are timed on idle banks, with
  // one row and with two rows in different banks. The limit of 6 is the
  // latency of the unregistered link that the stated performance figures were
  // measured with.
  localparam int RD_RSP_LATENCY = 6;

  int read_latency_max;

  task automatic directed_read_latency();
    read_latency_max = 0;
    for (int trial = 0; trial < 8; trial++) begin
      logic [BANK_INDEX_W-1:0] first_bank;
      logic [BANK_INDEX_W-1:0] second_bank;
      quiesce();
      first_bank   = BANK_INDEX_W'($urandom_range(BANKS - 1));
      second_bank  = BANK_INDEX_W'((int'(first_bank) + 1 + $urandom_range(BANKS - 2)) % BANKS);
      read_latency = -1;
      @(negedge clk);
      rd_valid     = 1'b1;
      rd_row_valid = trial % 2 == 0 ? 2'b01 : 2'b11;
      rd_addr[0]   = {first_bank, pick_row()};
      rd_addr[1]   = {second_bank, pick_row()};
      quiesce();
      check(read_latency >= 0 && read_latency <= RD_RSP_LATENCY, $sformatf(
            "DMA read %0d answered %0d cycles after acceptance, at most %0d allowed", trial, read_latency,
            RD_RSP_LATENCY));
      read_latency_max = read_latency > read_latency_max ? read_latency : read_latency_max;
    end
  endtask

  task automatic wait_init();
    while (cycle < ROWS + 4) @(negedge clk);
    check(first_grant_cycle == ROWS, $sformatf("access held through the sweep granted at cycle %0d", first_grant_cycle
          ));
  endtask

  initial begin
    int  window;
    int  start_rows;
    int  start_responses;
    real write_rate_seen;
    real read_rate_seen;

    passed                = 0;
    failed                = 0;
    finished              = 1'b0;
    rst_n                 = 1'b0;
    cycle                 = 0;
    p_req                 = '0;
    p_we                  = '0;
    p_addr                = '0;
    p_wdata               = '0;
    p_lane_we             = '0;
    p_granted             = '0;
    wr_valid              = '0;
    wr_addr               = '0;
    wr_data               = '0;
    wr_lane_we            = '0;
    wr_accepted           = '0;
    rd_valid              = 1'b0;
    rd_row_valid          = '0;
    rd_addr               = '0;
    rd_accepted           = 1'b0;
    inject                = 1'b0;
    inject_bank           = 0;
    inject_lane           = 0;
    inject_row            = '0;
    inject_mask           = '0;
    status.inject_arm     = 1'b0;
    status.inject_row     = '0;
    status.inject_lane    = '0;
    status.inject_mask    = '0;
    status.scrub_enable   = 1'b0;
    status.scrub_interval = 24'h100;
    hw_armed              = 1'b0;
    hw_fired_expected     = 0;
    hw_fired_seen         = 0;
    scrub_clear_records();
    stream_mode        = 1'b0;
    stream_row         = 0;
    sweep_mode         = 1'b0;
    sweep_index        = 0;
    first_cycle_access = 1'b0;
    reset_left         = 0;
    release_pending    = 1'b0;
    for (int p = 0; p < NODES * PORTS; p++) port_grants[p] = 0;
    next_read_id           = 0;
    accepted_rows          = 0;
    response_count         = 0;
    first_grant_cycle      = -1;
    corrected_seen         = 0;
    uncorrectable_seen     = 0;
    status_corrected_total = 0;
    injections             = 0;
    dma_waits              = 0;
    outside_accesses       = 0;
    same_bank_pairs        = 0;
    write_ready_low        = 0;
    last_write_cycle       = 0;
    write_unsettled        = 1'b0;
    idle_latency           = -1;
    last_read_cycle        = 0;
    read_latency           = -1;
    contend_node           = -1;
    contend_bank           = 0;
    for (int k = 0; k < BANKS; k++) dma_grants[k] = 0;
    traffic(0, 0, 0, 0, 0);
    model_reset();

    // ---- initialization sweep, then every row reads zero --------------------------
    reset_for(4);
    wait_init();
    quiesce();
    sweep_index = 0;
    sweep_mode  = 1'b1;
    while (sweep_index < BANKS * ROWS) @(negedge clk);
    quiesce();

    // ---- DMA streams to two banks with no compute traffic ----------------------------
    stream_mode = 1'b1;
    stream_row  = 0;
    traffic(0, 100, 0, 0, 0);
    repeat (20) @(negedge clk);
    window     = 1000;
    start_rows = accepted_rows;
    repeat (window) @(negedge clk);
    write_rate_seen = real'(accepted_rows - start_rows) / real'(window);
    check(write_rate_seen >= 1.9, $sformatf("write stream at %0.3f rows per cycle", write_rate_seen));
    quiesce();

    stream_mode = 1'b1;
    stream_row  = 0;
    traffic(0, 0, 100, 0, 0);
    repeat (20) @(negedge clk);
    start_responses = response_count;
    repeat (window) @(negedge clk);
    read_rate_seen = 2.0 * real'(response_count - start_responses) / real'(window);
    check(read_rate_seen >= 1.9, $sformatf("read stream at %0.3f rows per cycle", read_rate_seen));
    quiesce();

    // ---- wr_idle after a burst of DMA writes ---------------------------------------------
    directed_write_idle();

    // ---- response time of a lone DMA read -------------------------------------------------
    directed_read_latency();

    // ---- the DMA link under full contention, then a flush or a reset ----------------------
    directed_link(1'b0);
    directed_link(1'b1);

    // ---- every port and the DMA at once -------------------------------------------------
    traffic(30, 60, 60, 0, 64);
    repeat (CYCLES / 4) @(negedge clk);
    traffic(8, 90, 90, 20, 32);
    repeat (CYCLES / 4) @(negedge clk);
    traffic(60, 50, 50, 0, 2048);
    repeat (CYCLES / 4) @(negedge clk);

    // ---- reset in mid-traffic ---------------------------------------------------------
    reset_for(1 + $urandom_range(3));
    wait_init();
    traffic(20, 70, 70, 30, 16);
    repeat (CYCLES / 4) @(negedge clk);
    quiesce();
    directed_ecc();
    repeat (8) @(negedge clk);
    check(status_corrected_total == corrected_seen, "status counted every corrected read");
    directed_injector();
    directed_scrub(NODES < MAX_NODES);

    // situations the random traffic must have reached
    check(dma_waits > 0, "no DMA request ever waited behind compute");
    check(write_ready_low > 0, "DMA writes never held off by full queues");
    check(same_bank_pairs > 0, "no DMA read with both rows in one bank");
    check(NODES == MAX_NODES || outside_accesses > 0, "no DMA access beyond the instance");
    $display(
        "NODES=%0d: DMA streams at %0.3f rows per cycle written and %0.3f read, %0d DMA reads, %0d errors injected",
        NODES, write_rate_seen, read_rate_seen, next_read_id, injections);
    $display("NODES=%0d: wr_idle at most %0d cycles after the last write of a burst", NODES, idle_latency_max);
    $display("NODES=%0d: DMA read answered at most %0d cycles after acceptance", NODES, read_latency_max);
    finished = 1'b1;
  end

endmodule
