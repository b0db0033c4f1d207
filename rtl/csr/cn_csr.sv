// AXI4-Lite register file of one Cenote-NPU instance.
module cn_csr
  import cn_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                [1:0] instance_id,
           cn_axil_if.slave           axil,
           cn_csr_if.csr              ctl,
           cn_glb_status_if.csr       glb_status,
           cn_perf_if.csr             perf,
           cn_sem_if.sender           sem_tx,
           cn_sem_if.receiver         sem_rx,
    output logic                      irq
);

  // ==========================================================================
  // REGISTER MAP (word index = byte offset / 4)
  // ==========================================================================
  localparam int unsigned REG_INDEX_W = AXIL_ADDR_W - 2;
  typedef logic [REG_INDEX_W-1:0] reg_index_t;

  localparam reg_index_t REG_ID = 10'h000;
  localparam reg_index_t REG_VERSION = 10'h001;
  localparam reg_index_t REG_CTRL = 10'h002;
  localparam reg_index_t REG_STATUS = 10'h003;
  localparam reg_index_t REG_IRQ_STATUS = 10'h004;
  localparam reg_index_t REG_IRQ_ENABLE = 10'h005;
  localparam reg_index_t REG_INSTANCE = 10'h006;
  localparam reg_index_t REG_TILE_LIMIT = 10'h008;
  localparam reg_index_t REG_TILE_LIMIT_ACTIVE = 10'h009;
  localparam reg_index_t REG_WATCHDOG = 10'h00A;
  localparam reg_index_t REG_WATCHDOG_ACTIVE = 10'h00B;
  localparam reg_index_t REG_FAULT_INFO = 10'h010;
  localparam reg_index_t REG_FAULT_DESC_LO = 10'h011;
  localparam reg_index_t REG_FAULT_DESC_HI = 10'h012;
  localparam reg_index_t REG_FAULT_ADDR_LO = 10'h013;
  localparam reg_index_t REG_FAULT_ADDR_HI = 10'h014;
  localparam reg_index_t REG_ECC_CORRECTED = 10'h018;
  localparam reg_index_t REG_ECC_UNCORRECTABLE = 10'h019;
  localparam reg_index_t REG_ECC_LAST_ROW = 10'h01A;
  localparam reg_index_t REG_CYCLE_LO = 10'h020;
  localparam reg_index_t REG_CYCLE_HI = 10'h021;
  localparam reg_index_t REG_LAYERS_DONE = 10'h022;
  localparam reg_index_t REG_TILES_DONE = 10'h023;
  localparam reg_index_t REG_TILE_OVERRUNS = 10'h024;
  localparam reg_index_t REG_BUSY_CYCLES = 10'h025;
  localparam reg_index_t REG_ECC_INJECT_CTRL = 10'h028;
  localparam reg_index_t REG_ECC_INJECT_ROW = 10'h029;
  localparam reg_index_t REG_SCRUB_CTRL = 10'h02C;
  localparam reg_index_t REG_SCRUB_INTERVAL = 10'h02D;
  localparam reg_index_t REG_SCRUB_STATUS = 10'h02E;
  localparam reg_index_t REG_SCRUB_PASSES = 10'h02F;
  localparam reg_index_t REG_SCRUB_CORRECTED = 10'h030;
  localparam reg_index_t REG_SCRUB_UNCORRECTABLE = 10'h031;
  localparam reg_index_t REG_SCRUB_LAST_ROW = 10'h032;
  localparam reg_index_t REG_PERF_CLEAR = 10'h034;
  localparam reg_index_t REG_RING_FIRST = 10'h040;  // eight words per ring
  localparam reg_index_t REG_CTX_FIRST = 10'h060;  // four words per ring
  localparam reg_index_t REG_SEM_COUNT_FIRST = 10'h080;  // one word per semaphore
  localparam reg_index_t REG_SEM_SIGNAL = 10'h090;
  localparam reg_index_t REG_SEM_CLEAR = 10'h091;
  localparam reg_index_t REG_PERF_FIRST = 10'h0C0;  // two words per counter
  localparam int unsigned PERF_COUNTERS = 24;

  // words within a ring block
  localparam logic [2:0] RING_BASE_LO = 3'd0;
  localparam logic [2:0] RING_BASE_HI = 3'd1;
  localparam logic [2:0] RING_SIZE = 3'd2;
  localparam logic [2:0] RING_HEAD = 3'd3;
  localparam logic [2:0] RING_TAIL = 3'd4;
  localparam logic [2:0] RING_STATE = 3'd5;
  localparam logic [2:0] RING_SAVE_LO = 3'd6;

  localparam logic [31:0] ID_VALUE = 32'h434E_5055;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] WATCHDOG_RESET = 32'h0001_0000;

  localparam int unsigned IRQ_BITS = 12;
  localparam int unsigned IRQ_RING_DONE = 0;
  localparam int unsigned IRQ_RING_FAULT = 4;
  localparam int unsigned IRQ_TILE_OVERRUN = 8;
  localparam int unsigned IRQ_ECC = 9;
  localparam int unsigned IRQ_SEM_FAULT = 10;
  localparam int unsigned IRQ_SCRUB = 11;

  // ==========================================================================
  // AXI4-LITE CHANNELS
  // ==========================================================================
  reg_index_t                   aw_index;
  logic                         aw_aligned;
  logic       [AXIL_DATA_W-1:0] w_data;
  // Single-bit fields read the strobe of byte 0, and the mask carries the others.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [            3:0] w_strb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         write_fire;
  logic                         write_stall;
  logic                         write_mapped;
  logic       [AXIL_DATA_W-1:0] write_mask;
  reg_index_t                   ar_index;
  logic                         ar_aligned;
  logic                         read_fire;
  logic                         read_mapped;
  logic       [AXIL_DATA_W-1:0] read_value;

  cn_csr_axil u_axil (
      .clk         (clk),
      .rst_n       (rst_n),
      .axil        (axil),
      .write_stall (write_stall),
      .write_mapped(write_mapped),
      .read_mapped (read_mapped),
      .read_value  (read_value),
      .write_fire  (write_fire),
      .aw_index    (aw_index),
      .aw_aligned  (aw_aligned),
      .w_data      (w_data),
      .w_strb      (w_strb),
      .write_mask  (write_mask),
      .read_fire   (read_fire),
      .ar_index    (ar_index),
      .ar_aligned  (ar_aligned)
  );

  // ==========================================================================
  // WRITE DECODE
  // ==========================================================================
  logic                   write_ring;
  logic [  RING_ID_W-1:0] write_ring_id;
  logic [            2:0] write_ring_word;
  logic                   write_sem_signal;
  logic                   write_sem_clear;
  logic                   write_perf;
  // Only the low half of a written value holds fields that are decoded here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXIL_DATA_W-1:0] write_value;  // new bits where strobed, zero elsewhere
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   sem_signal_remote;
  logic                   sem_tx_busy;

  assign write_ring = aw_index[REG_INDEX_W-1:5] == REG_RING_FIRST[REG_INDEX_W-1:5];
  assign write_ring_id = aw_index[4:3];
  assign write_ring_word = aw_index[2:0];
  assign write_sem_signal = aw_index == REG_SEM_SIGNAL;
  assign write_sem_clear = aw_index == REG_SEM_CLEAR;
  assign write_perf        = aw_index[REG_INDEX_W-1:6] == REG_PERF_FIRST[REG_INDEX_W-1:6] &&
      32'(aw_index[5:1]) < PERF_COUNTERS;
  assign write_value = w_data & write_mask;

  // A host signal to another instance waits here while the previous one is still offered on the port.
  assign sem_signal_remote = write_value[1:0] != instance_id;
  assign write_stall = write_sem_signal && w_strb[0] && sem_signal_remote && sem_tx_busy;

  always_comb begin
    write_mapped = aw_aligned;
    if (aw_aligned) begin
      unique case (aw_index)
        REG_ID, REG_VERSION, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_INSTANCE,
        REG_TILE_LIMIT, REG_TILE_LIMIT_ACTIVE, REG_WATCHDOG, REG_WATCHDOG_ACTIVE,
        REG_FAULT_INFO, REG_FAULT_DESC_LO, REG_FAULT_DESC_HI, REG_FAULT_ADDR_LO, REG_FAULT_ADDR_HI,
        REG_ECC_CORRECTED, REG_ECC_UNCORRECTABLE, REG_ECC_LAST_ROW,
        REG_CYCLE_LO, REG_CYCLE_HI, REG_LAYERS_DONE, REG_TILES_DONE, REG_TILE_OVERRUNS, REG_BUSY_CYCLES,
        REG_ECC_INJECT_CTRL, REG_ECC_INJECT_ROW, REG_SCRUB_CTRL, REG_SCRUB_INTERVAL, REG_SCRUB_STATUS,
        REG_SCRUB_PASSES, REG_SCRUB_CORRECTED, REG_SCRUB_UNCORRECTABLE, REG_SCRUB_LAST_ROW, REG_PERF_CLEAR,
        REG_SEM_SIGNAL, REG_SEM_CLEAR:
        write_mapped = 1'b1;
        default: begin
          write_mapped = write_ring || write_perf || aw_index[REG_INDEX_W-1:4] == REG_SEM_COUNT_FIRST[REG_INDEX_W-1:4] ||
              aw_index[REG_INDEX_W-1:4] == REG_CTX_FIRST[REG_INDEX_W-1:4];
        end
      endcase
    end
  end

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // ==========================================================================
  // CONTROL REGISTERS
  // ==========================================================================
  logic                ctrl_enable;
  logic                ctrl_halt;
  logic [IRQ_BITS-1:0] irq_status;
  logic [IRQ_BITS-1:0] irq_enable;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;
  logic [        31:0] tile_limit_shadow;
  logic [        31:0] tile_limit_active;
  logic [        31:0] watchdog_shadow;
  logic [        31:0] watchdog_active;
  logic                sem_fault;
  logic                do_write;

  assign do_write = write_fire && write_mapped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      ctrl_halt   <= 1'b0;
      irq_enable  <= '0;
    end else if (do_write && aw_index == REG_CTRL) begin
      if (w_strb[0]) begin
        ctrl_enable <= w_data[0];
        ctrl_halt   <= w_data[1];
      end
    end else if (do_write && aw_index == REG_IRQ_ENABLE) begin
      irq_enable <= IRQ_BITS'(merge(32'(irq_enable), w_data, write_mask));
    end
  end

  // interrupt status, set wins over clear
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_RING_DONE+:NUM_RINGS] = ctl.ring_done;
    if (ctl.fault_valid) irq_set[IRQ_RING_FAULT+int'(ctl.fault_ring)] = 1'b1;
    irq_set[IRQ_TILE_OVERRUN] = ctl.tile_overrun;
    irq_set[IRQ_ECC] = glb_status.ecc_uncorrectable;
    irq_set[IRQ_SEM_FAULT] = sem_fault;
    irq_set[IRQ_SCRUB] = glb_status.scrub_uncorrectable != '0;
    irq_clear = (do_write && aw_index == REG_IRQ_STATUS) ? IRQ_BITS'(write_value) : '0;
  end

  logic irq_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status  <= '0;
      irq_pending <= 1'b0;
    end else begin
      irq_status  <= (irq_status & ~irq_clear) | irq_set;
      irq_pending <= |(irq_status & irq_enable);
    end
  end

  assign irq = irq_pending && rst_n;

  // shadowed limits; a commit takes the shadow value from before a write in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_limit_shadow <= '0;
      tile_limit_active <= '0;
      watchdog_shadow   <= WATCHDOG_RESET;
      watchdog_active   <= WATCHDOG_RESET;
    end else begin
      if (do_write && aw_index == REG_TILE_LIMIT) begin
        tile_limit_shadow <= merge(tile_limit_shadow, w_data, write_mask);
      end
      if (do_write && aw_index == REG_WATCHDOG) begin
        watchdog_shadow <= merge(watchdog_shadow, w_data, write_mask);
      end
      if (ctl.commit) begin
        tile_limit_active <= tile_limit_shadow;
        watchdog_active   <= watchdog_shadow;
      end
    end
  end

  assign ctl.enable         = ctrl_enable;
  assign ctl.halt           = ctrl_halt;
  assign ctl.glb_ready      = glb_status.init_done;
  assign ctl.tile_limit     = tile_limit_active;
  assign ctl.watchdog_limit = watchdog_active;

  // ==========================================================================
  // ERROR INJECTION AND SCRUB
  // ==========================================================================
  logic [ GLB_GROW_W-1:0] inject_row;
  logic [AXIL_DATA_W-1:0] inject_ctrl;
  logic                   scrub_enable;
  logic [           23:0] scrub_interval;
  logic [           31:0] scrub_passes;
  logic [           31:0] scrub_corrected;
  logic [           31:0] scrub_uncorrectable;
  logic [ GLB_GROW_W-1:0] scrub_last_row;

  cn_csr_glb u_glb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .write_inject_ctrl     (do_write && aw_index == REG_ECC_INJECT_CTRL),
      .write_inject_row      (do_write && aw_index == REG_ECC_INJECT_ROW),
      .write_scrub_ctrl      (do_write && aw_index == REG_SCRUB_CTRL && w_strb[0]),
      .write_scrub_interval  (do_write && aw_index == REG_SCRUB_INTERVAL),
      .write_data            (w_data),
      .write_mask            (write_mask),
      .inject_fired          (glb_status.inject_fired),
      .scrub_pass            (glb_status.scrub_pass),
      .scrub_corrected_in    (glb_status.scrub_corrected),
      .scrub_uncorrectable_in(glb_status.scrub_uncorrectable),
      .scrub_error_row       (glb_status.scrub_error_row),
      .inject_arm            (glb_status.inject_arm),
      .inject_row            (inject_row),
      .inject_lane           (glb_status.inject_lane),
      .inject_mask           (glb_status.inject_mask),
      .inject_ctrl           (inject_ctrl),
      .scrub_enable          (scrub_enable),
      .scrub_interval        (scrub_interval),
      .scrub_passes          (scrub_passes),
      .scrub_corrected       (scrub_corrected),
      .scrub_uncorrectable   (scrub_uncorrectable),
      .scrub_last_row        (scrub_last_row)
  );

  assign glb_status.inject_row     = inject_row;
  assign glb_status.scrub_enable   = scrub_enable;
  assign glb_status.scrub_interval = scrub_interval;

  // ==========================================================================
  // FAULT RECORD
  // ==========================================================================
  logic                       fault_record_valid;
  cn_fault_e                  fault_record_code;
  logic      [ RING_ID_W-1:0] fault_record_ring;
  logic      [AXI_ADDR_W-1:0] fault_record_desc;
  logic      [AXI_ADDR_W-1:0] fault_record_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_record_valid <= 1'b0;
      fault_record_code  <= FAULT_NONE;
      fault_record_ring  <= '0;
      fault_record_desc  <= '0;
      fault_record_addr  <= '0;
    end else if (ctl.fault_valid) begin
      fault_record_valid <= 1'b1;
      fault_record_code  <= ctl.fault_code;
      fault_record_ring  <= ctl.fault_ring;
      fault_record_desc  <= ctl.fault_desc;
      fault_record_addr  <= ctl.fault_addr;
    end else if (do_write && aw_index == REG_FAULT_INFO) begin
      fault_record_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // RINGS
  // ==========================================================================
  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_base;
  logic [NUM_RINGS-1:0][           3:0] ring_size;
  logic [NUM_RINGS-1:0][RING_IDX_W-1:0] ring_head;
  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_save;

  cn_csr_rings u_rings (
      .clk            (clk),
      .rst_n          (rst_n),
      .write          (do_write && write_ring),
      .write_ring_id  (write_ring_id),
      .write_ring_word(write_ring_word),
      .write_data     (w_data),
      .write_mask     (write_mask),
      .ring_base      (ring_base),
      .ring_size      (ring_size),
      .ring_head      (ring_head),
      .ring_save      (ring_save),
      .doorbell       (ctl.doorbell),
      .ring_clear     (ctl.ring_clear)
  );

  assign ctl.ring_base      = ring_base;
  assign ctl.ring_size_log2 = ring_size;
  assign ctl.ring_head      = ring_head;
  assign ctl.ring_save      = ring_save;

  // ==========================================================================
  // SEMAPHORES AND COUNTERS
  // ==========================================================================
  logic [  NUM_SEMS-1:0][7:0] sem_count;
  logic [  NUM_SEMS-1:0]      sem_faulted;
  logic [          31:0]      ecc_corrected;
  logic [          31:0]      ecc_uncorrectable;
  logic [GLB_GROW_W-1:0]      ecc_last_row;
  logic [          31:0]      cycle_low;
  logic [          31:0]      cycle_snapshot;
  logic [          31:0]      layers_done;
  logic [          31:0]      tiles_done;
  logic [          31:0]      tile_overruns;
  logic [          31:0]      busy_cycles;

  cn_csr_sem u_sem (
      .clk        (clk),
      .rst_n      (rst_n),
      .instance_id(instance_id),
      .host_signal(do_write && write_sem_signal && w_strb[0]),
      .host_dest  (write_value[1:0]),
      .host_index (write_value[7:4]),
      .host_clear ((do_write && write_sem_clear) ? write_value[NUM_SEMS-1:0] : '0),
      .cmd_signal (ctl.sem_signal_valid),
      .cmd_dest   (ctl.sem_signal_dest),
      .cmd_index  (ctl.sem_signal_index),
      .cmd_ready  (ctl.sem_signal_ready),
      .take_valid (ctl.sem_take_valid),
      .take_index (ctl.sem_take_index),
      .take_count (ctl.sem_take_count),
      .take_done  (ctl.sem_take_done),
      .sem_tx     (sem_tx),
      .sem_rx     (sem_rx),
      .tx_busy    (sem_tx_busy),
      .count      (sem_count),
      .faulted    (sem_faulted),
      .fault      (sem_fault)
  );

  assign ctl.sem_count   = sem_count;
  assign ctl.sem_faulted = sem_faulted;

  cn_csr_counters u_counters (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ecc_corrected_in    (glb_status.ecc_corrected),
      .ecc_uncorrectable_in(glb_status.ecc_uncorrectable),
      .ecc_addr            (glb_status.ecc_addr),
      .layer_done          (ctl.layer_done),
      .tile_done           (ctl.tile_done),
      .tile_overrun        (ctl.tile_overrun),
      .cluster_busy        (ctl.cluster_busy),
      .snapshot            (read_fire && ar_index == REG_CYCLE_LO),
      .ecc_corrected       (ecc_corrected),
      .ecc_uncorrectable   (ecc_uncorrectable),
      .ecc_last_row        (ecc_last_row),
      .cycle_low           (cycle_low),
      .cycle_snapshot      (cycle_snapshot),
      .layers_done         (layers_done),
      .tiles_done          (tiles_done),
      .tile_overruns       (tile_overruns),
      .busy_cycles         (busy_cycles)
  );

  logic [31:0] perf_low;
  logic [31:0] perf_high;
  logic        read_perf;

  cn_csr_perf u_perf (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (do_write && aw_index == REG_PERF_CLEAR && w_strb[0] && w_data[0]),
      .events           (perf),
      .cluster_busy     (ctl.cluster_busy),
      .stall_load       (ctl.stall_load),
      .stall_store      (ctl.stall_store),
      .layer_done       (ctl.layer_done),
      .tile_done        (ctl.tile_done),
      .commit           (ctl.commit),
      .commit_ring      (ctl.commit_ring),
      .ecc_corrected    (glb_status.ecc_corrected),
      .ecc_uncorrectable(glb_status.ecc_uncorrectable),
      .ring_state       (ctl.ring_state),
      .ring_head        (ring_head),
      .ring_tail        (ctl.ring_tail),
      .read_low         (read_fire && read_perf && !ar_index[0]),
      .read_index       (ar_index[5:1]),
      .low_word         (perf_low),
      .high_word        (perf_high)
  );

  // ==========================================================================
  // READ MUX
  // ==========================================================================
  logic [RING_ID_W-1:0] read_ring_id;
  logic                 read_ring;
  logic                 read_sem;
  logic                 read_ctx;
  logic [RING_ID_W-1:0] read_ctx_ring;

  assign read_perf = ar_index[REG_INDEX_W-1:6] == REG_PERF_FIRST[REG_INDEX_W-1:6] && 32'(ar_index[5:1]) < PERF_COUNTERS;

  assign read_ring_id = ar_index[4:3];
  assign read_ring     = ar_index[REG_INDEX_W-1:5] == REG_RING_FIRST[REG_INDEX_W-1:5];
  assign read_sem      = ar_index[REG_INDEX_W-1:4] == REG_SEM_COUNT_FIRST[REG_INDEX_W-1:4];
  assign read_ctx      = ar_index[REG_INDEX_W-1:4] == REG_CTX_FIRST[REG_INDEX_W-1:4];
  assign read_ctx_ring = ar_index[3:2];

  always_comb begin
    read_value  = '0;
    read_mapped = ar_aligned;
    unique case (ar_index)
      REG_ID: read_value = ID_VALUE;
      REG_VERSION: read_value = VERSION_VALUE;
      REG_CTRL: read_value = {30'b0, ctrl_halt, ctrl_enable};
      REG_STATUS: read_value = {29'b0, ctrl_halt && ctl.idle, glb_status.init_done, ctl.idle};
      REG_IRQ_STATUS: read_value = 32'(irq_status);
      REG_IRQ_ENABLE: read_value = 32'(irq_enable);
      REG_INSTANCE: read_value = {30'b0, instance_id};
      REG_TILE_LIMIT: read_value = tile_limit_shadow;
      REG_TILE_LIMIT_ACTIVE: read_value = tile_limit_active;
      REG_WATCHDOG: read_value = watchdog_shadow;
      REG_WATCHDOG_ACTIVE: read_value = watchdog_active;
      REG_FAULT_INFO: read_value = {fault_record_valid, 21'b0, fault_record_ring, fault_record_code};
      REG_FAULT_DESC_LO: read_value = fault_record_desc[31:0];
      REG_FAULT_DESC_HI: read_value = {24'b0, fault_record_desc[AXI_ADDR_W-1:32]};
      REG_FAULT_ADDR_LO: read_value = fault_record_addr[31:0];
      REG_FAULT_ADDR_HI: read_value = {24'b0, fault_record_addr[AXI_ADDR_W-1:32]};
      REG_ECC_CORRECTED: read_value = ecc_corrected;
      REG_ECC_UNCORRECTABLE: read_value = ecc_uncorrectable;
      REG_ECC_LAST_ROW: read_value = 32'(ecc_last_row);
      REG_CYCLE_LO: read_value = cycle_low;
      REG_CYCLE_HI: read_value = cycle_snapshot;
      REG_LAYERS_DONE: read_value = layers_done;
      REG_TILES_DONE: read_value = tiles_done;
      REG_TILE_OVERRUNS: read_value = tile_overruns;
      REG_BUSY_CYCLES: read_value = busy_cycles;
      REG_ECC_INJECT_CTRL: read_value = inject_ctrl;
      REG_ECC_INJECT_ROW: read_value = 32'(inject_row);
      REG_SCRUB_CTRL: read_value = {31'b0, scrub_enable};
      REG_SCRUB_INTERVAL: read_value = {8'b0, scrub_interval};
      REG_SCRUB_STATUS: begin
        read_value = {14'b0, glb_status.scrub_visit, scrub_enable && glb_status.init_done, 5'b0, glb_status.scrub_row};
      end
      REG_SCRUB_PASSES: read_value = scrub_passes;
      REG_SCRUB_CORRECTED: read_value = scrub_corrected;
      REG_SCRUB_UNCORRECTABLE: read_value = scrub_uncorrectable;
      REG_SCRUB_LAST_ROW: read_value = 32'(scrub_last_row);
      REG_PERF_CLEAR: read_value = '0;
      REG_SEM_SIGNAL, REG_SEM_CLEAR: read_value = '0;
      default: begin
        if (read_ring) begin
          unique case (ar_index[2:0])
            RING_BASE_LO: read_value = ring_base[read_ring_id][31:0];
            RING_BASE_HI: read_value = {24'b0, ring_base[read_ring_id][AXI_ADDR_W-1:32]};
            RING_SIZE: read_value = {28'b0, ring_size[read_ring_id]};
            RING_HEAD: read_value = {20'b0, ring_head[read_ring_id]};
            RING_TAIL: read_value = {20'b0, ctl.ring_tail[read_ring_id]};
            RING_STATE: read_value = {29'b0, ctl.ring_state[read_ring_id]};
            RING_SAVE_LO: read_value = ring_save[read_ring_id][31:0];
            default: read_value = {24'b0, ring_save[read_ring_id][AXI_ADDR_W-1:32]};
          endcase
        end else if (read_sem) begin
          read_value = {23'b0, sem_faulted[ar_index[3:0]], sem_count[ar_index[3:0]]};
        end else if (read_ctx) begin
          unique case (ar_index[1:0])
            2'd0: read_value = ctl.ctx_desc[read_ctx_ring][31:0];
            2'd1: read_value = {24'b0, ctl.ctx_desc[read_ctx_ring][AXI_ADDR_W-1:32]};
            2'd2: read_value = ctl.ctx_tile[read_ctx_ring];
            default: begin
              read_value = {14'b0, ctl.ctx_saved[read_ctx_ring], ctl.ctx_valid[read_ctx_ring], 4'b0,
                            ctl.ctx_index[read_ctx_ring]};
            end
          endcase
        end else if (read_perf) begin
          read_value = ar_index[0] ? perf_high : perf_low;
        end else begin
          read_mapped = 1'b0;
        end
      end
    endcase
  end

endmodule
