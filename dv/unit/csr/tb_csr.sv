`include "cn_stop_on_fail.svh"

module tb_csr;
  import cn_pkg::*;

  import "DPI-C" function int cn_reg_count();
  import "DPI-C" function string cn_reg_name(input int index);
  import "DPI-C" function int cn_reg_offset(input int index);
  import "DPI-C" function int cn_reg_reset(input int index);
  import "DPI-C" function int cn_reg_kind(input int index);
  import "DPI-C" function int cn_reg_lookup(input string name);
  import "DPI-C" function int cn_field_mask(input string name);

  localparam logic [1:0] INSTANCE = 2'd2;

  logic clk;
  logic rst_n;
  logic irq;
  int   passed;
  int   failed;

  cn_axil_if axil ();
  cn_csr_if ctl ();
  cn_glb_status_if glb_status ();
  cn_perf_if perf ();
  cn_sem_if sem_tx ();
  cn_sem_if sem_rx ();

  cn_csr u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .instance_id(INSTANCE),
      .axil       (axil),
      .ctl        (ctl),
      .glb_status (glb_status),
      .perf       (perf),
      .sem_tx     (sem_tx),
      .sem_rx     (sem_rx),
      .irq        (irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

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

  task automatic check_eq(input logic [31:0] seen, input logic [31:0] expected, input string what);
    check(seen === expected, $sformatf("%s: seen 0x%08h expected 0x%08h", what, seen, expected));
  endtask

  function automatic logic [11:0] reg_at(input string name);
    int offset;
    offset = cn_reg_lookup(name);
    if (offset < 0) $fatal(1, "register %s missing from the header", name);
    return 12'(offset);
  endfunction

  // ==========================================================================
  // HOST SIDE
  // ==========================================================================
  // Every driver works on the falling edge, so a handshake is decided by the
  // values seen there and takes place on the following rising edge.
  int back_pressure = 50;  // percent of cycles with bready or rready low

  task automatic drive_aw(input logic [11:0] addr);
    repeat ($urandom_range(0, 2)) @(negedge clk);
    axil.aw_valid = 1'b1;
    axil.aw_addr  = addr;
    while (!axil.aw_ready) @(negedge clk);
    @(negedge clk);
    axil.aw_valid = 1'b0;
    axil.aw_addr  = 12'($urandom);
  endtask

  task automatic drive_w(input logic [31:0] data, input logic [3:0] strb);
    repeat ($urandom_range(0, 2)) @(negedge clk);
    axil.w_valid = 1'b1;
    axil.w_data  = data;
    axil.w_strb  = strb;
    while (!axil.w_ready) @(negedge clk);
    @(negedge clk);
    axil.w_valid = 1'b0;
    axil.w_data  = $urandom;
  endtask

  task automatic write_strb(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                            output logic [1:0] resp);
    fork
      drive_aw(addr);
      drive_w(data, strb);
    join
    forever begin
      axil.b_ready = ($urandom_range(0, 99) >= back_pressure);
      if (axil.b_valid && axil.b_ready) begin
        resp = axil.b_resp;
        @(negedge clk);
        axil.b_ready = 1'b0;
        break;
      end
      @(negedge clk);
    end
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write_strb(addr, data, 4'hF, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("write 0x%03h answered OKAY", addr));
  endtask

  task automatic read_resp(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    repeat ($urandom_range(0, 2)) @(negedge clk);
    axil.ar_valid = 1'b1;
    axil.ar_addr  = addr;
    while (!axil.ar_ready) @(negedge clk);
    @(negedge clk);
    axil.ar_valid = 1'b0;
    forever begin
      axil.r_ready = ($urandom_range(0, 99) >= back_pressure);
      if (axil.r_valid && axil.r_ready) begin
        data = axil.r_data;
        resp = axil.r_resp;
        @(negedge clk);
        axil.r_ready = 1'b0;
        break;
      end
      @(negedge clk);
    end
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read_resp(addr, data, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("read 0x%03h answered OKAY", addr));
  endtask

  task automatic expect_reg(input string name, input logic [31:0] expected);
    logic [31:0] data;
    read(reg_at(name), data);
    check_eq(data, expected, name);
  endtask

  // ==========================================================================
  // COMMAND PROCESSOR AND GLB SIDE
  // ==========================================================================
  task automatic idle_inputs();
    axil.aw_valid                  = 1'b0;
    axil.aw_addr                   = '0;
    axil.w_valid                   = 1'b0;
    axil.w_data                    = '0;
    axil.w_strb                    = '0;
    axil.b_ready                   = 1'b0;
    axil.ar_valid                  = 1'b0;
    axil.ar_addr                   = '0;
    axil.r_ready                   = 1'b0;
    ctl.ring_tail                  = '0;
    ctl.ring_state                 = '{default: RING_IDLE};
    ctl.commit                     = 1'b0;
    ctl.idle                       = 1'b0;
    ctl.fault_valid                = 1'b0;
    ctl.fault_code                 = FAULT_NONE;
    ctl.fault_ring                 = '0;
    ctl.fault_desc                 = '0;
    ctl.fault_addr                 = '0;
    ctl.ring_done                  = '0;
    ctl.tile_overrun               = 1'b0;
    ctl.layer_done                 = 1'b0;
    ctl.tile_done                  = 1'b0;
    ctl.cluster_busy               = '0;
    ctl.sem_signal_valid           = 1'b0;
    ctl.sem_signal_dest            = '0;
    ctl.sem_signal_index           = '0;
    ctl.sem_take_valid             = 1'b0;
    ctl.sem_take_index             = '0;
    ctl.sem_take_count             = '0;
    ctl.ctx_valid                  = '0;
    ctl.ctx_saved                  = '0;
    ctl.ctx_desc                   = '0;
    ctl.ctx_tile                   = '0;
    ctl.ctx_index                  = '0;
    glb_status.init_done           = 1'b0;
    glb_status.ecc_corrected       = '0;
    glb_status.ecc_uncorrectable   = 1'b0;
    glb_status.ecc_addr            = '0;
    glb_status.inject_fired        = 1'b0;
    glb_status.scrub_row           = '0;
    glb_status.scrub_visit         = 1'b0;
    glb_status.scrub_pass          = 1'b0;
    glb_status.scrub_corrected     = '0;
    glb_status.scrub_uncorrectable = '0;
    glb_status.scrub_error_row     = '0;
    ctl.stall_load                 = 1'b0;
    ctl.stall_store                = 1'b0;
    perf.step                      = '0;
    perf.stall_input               = '0;
    perf.stall_drain               = '0;
    perf.read_issue                = 1'b0;
    perf.read_beat                 = 1'b0;
    perf.read_finish               = 1'b0;
    perf.write_beat                = 1'b0;
    perf.glb_write                 = 1'b0;
    ctl.commit                     = 1'b0;
    ctl.commit_ring                = '0;
    sem_tx.ready                   = 1'b0;
    sem_rx.valid                   = 1'b0;
    sem_rx.instance_id             = '0;
    sem_rx.index                   = '0;
  endtask

  // pulse counters
  int         doorbells[NUM_RINGS];
  int         clears   [NUM_RINGS];
  int         tx_count;
  logic [1:0] tx_dest;
  logic [3:0] tx_index;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ctl.doorbell[r]) doorbells[r]++;
        if (ctl.ring_clear[r]) clears[r]++;
      end
      if (sem_tx.valid && sem_tx.ready) begin
        tx_count++;
        tx_dest  = sem_tx.instance_id;
        tx_index = sem_tx.index;
      end
    end
  end

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) @(negedge clk);
    check(!axil.aw_ready && !axil.w_ready && !axil.ar_ready && !sem_rx.ready, "slave readies low in reset");
    check(!axil.b_valid && !axil.r_valid && !sem_tx.valid && !irq, "valids and irq low in reset");
    rst_n = 1'b1;
    #1;
  endtask

  // Waits for the falling edge tx_before the rising edge on which the DUT performs the pending write.
  task automatic wait_write_fire();
    while (!u_dut.write_fire) @(negedge clk);
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_reset_values();
    int count;
    logic [31:0] data;
    logic [31:0] expected;
    logic [1:0] resp;
    count = cn_reg_count();
    check(count == 25 + 32 + 16 + 18 + 10 + 2 * 24, "header lists every register");
    for (int i = 0; i < count; i++) begin
      read_resp(12'(cn_reg_offset(i)), data, resp);
      check(resp == AXI_RESP_OKAY, $sformatf("%s at 0x%03h is mapped", cn_reg_name(i), cn_reg_offset(i)));
      expected = cn_reg_kind(i) == 1 ? 32'(INSTANCE) : cn_reg_reset(i);
      if (cn_reg_kind(i) == 2) begin
        check(data != 0 && data < 32'd5000, $sformatf("%s counts from reset (0x%08h)", cn_reg_name(i), data));
      end else begin
        check_eq(data, expected, $sformatf("reset value of %s", cn_reg_name(i)));
      end
    end
  endtask

  task automatic test_first_cycle_access();
    logic [31:0] data;
    // address and data offered in the last reset cycle are taken on the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    @(negedge clk);
    axil.ar_valid = 1'b1;
    axil.ar_addr  = reg_at("ID");
    axil.aw_valid = 1'b1;
    axil.aw_addr  = reg_at("IRQ_ENABLE");
    axil.w_valid  = 1'b1;
    axil.w_data   = 32'h0000_0155;
    axil.w_strb   = 4'hF;
    #1;
    check(!axil.ar_ready && !axil.aw_ready && !axil.w_ready, "nothing accepted while rst_n is low");
    rst_n = 1'b1;
    #1;
    check(axil.ar_ready && axil.aw_ready && axil.w_ready, "readies high in the first cycle after reset");
    @(negedge clk);
    axil.ar_valid = 1'b0;
    axil.aw_valid = 1'b0;
    axil.w_valid  = 1'b0;
    axil.r_ready  = 1'b1;
    axil.b_ready  = 1'b1;
    begin
      bit got_read;
      bit got_write;
      got_read  = 1'b0;
      got_write = 1'b0;
      while (!got_read || !got_write) begin
        if (axil.r_valid && !got_read) begin
          got_read = 1'b1;
          check_eq(axil.r_data, 32'h434E_5055, "ID read in the first cycle after reset");
        end
        if (axil.b_valid && !got_write) begin
          got_write = 1'b1;
          check(axil.b_resp == AXI_RESP_OKAY, "first-cycle write answered OKAY");
        end
        @(negedge clk);
      end
    end
    @(negedge clk);
    axil.r_ready = 1'b0;
    axil.b_ready = 1'b0;
    read(reg_at("IRQ_ENABLE"), data);
    check_eq(data, 32'h155, "first-cycle write landed");
  endtask

  task automatic test_read_write();
    logic [31:0] data;
    logic [ 1:0] resp;
    write(reg_at("CTRL"), 32'hFFFF_FFFF);
    expect_reg("CTRL", 32'h3);
    check(ctl.enable && ctl.halt, "CTRL drives enable and halt");
    write(reg_at("CTRL"), 32'h1);
    check(ctl.enable && !ctl.halt, "CTRL clears halt");
    write(reg_at("IRQ_ENABLE"), 32'hFFFF_FFFF);
    expect_reg("IRQ_ENABLE", cn_field_mask("IRQ_ALL"));
    write(reg_at("IRQ_ENABLE"), 32'h0);

    // byte strobes
    write(reg_at("TILE_LIMIT"), 32'h1122_3344);
    write_strb(reg_at("TILE_LIMIT"), 32'hAABB_CCDD, 4'b0101, resp);
    check(resp == AXI_RESP_OKAY, "strobed write OKAY");
    expect_reg("TILE_LIMIT", 32'h11BB_33DD);
    write_strb(reg_at("TILE_LIMIT"), 32'h0, 4'b0000, resp);
    expect_reg("TILE_LIMIT", 32'h11BB_33DD);
    write_strb(reg_at("CTRL"), 32'h0, 4'b1110, resp);
    check(resp == AXI_RESP_OKAY, "CTRL write without byte 0 OKAY");
    expect_reg("CTRL", 32'h1);
    check(ctl.enable && !ctl.halt, "CTRL holds without byte 0");

    // read-only registers ignore writes
    write(reg_at("ID"), 32'h0);
    expect_reg("ID", 32'h434E_5055);
    write(reg_at("VERSION"), 32'h0);
    expect_reg("VERSION", 32'h0001_0000);
    write(reg_at("INSTANCE"), 32'h0);
    expect_reg("INSTANCE", 32'(INSTANCE));
    read(reg_at("TILE_LIMIT_ACTIVE"), data);
    write(reg_at("TILE_LIMIT_ACTIVE"), ~data);
    expect_reg("TILE_LIMIT_ACTIVE", data);
    write(reg_at("SEM_SIGNAL"), 32'h0000_0000);  // increments semaphore 0 of instance 0, another instance
    read(reg_at("SEM_SIGNAL"), data);
    check_eq(data, 0, "SEM_SIGNAL reads 0");
    sem_tx.ready = 1'b1;
    repeat (3) @(negedge clk);
    sem_tx.ready = 1'b0;

    // rings
    for (int r = 0; r < NUM_RINGS; r++) begin
      string p;
      p = $sformatf("RING%0d_", r);
      write(reg_at({p, "BASE_LO"}), 32'hDEAD_BEEF + r);
      expect_reg({p, "BASE_LO"}, (32'hDEAD_BEEF + r) & 32'hFFFF_FFE0);
      write(reg_at({p, "BASE_HI"}), 32'h1234_5600 + r);
      expect_reg({p, "BASE_HI"}, r);
      check(ctl.ring_base[r] == {8'(r), (32'hDEAD_BEEF + r) & 32'hFFFF_FFE0}, "ring base to the command processor");
      write(reg_at({p, "SAVE_LO"}), 32'h0000_1234);
      write(reg_at({p, "SAVE_HI"}), 32'hFFFF_FF80);
      expect_reg({p, "SAVE_LO"}, 32'h0000_1220);
      expect_reg({p, "SAVE_HI"}, 32'h80);
      check(ctl.ring_save[r] == 40'h80_0000_1220, "ring save area to the command processor");
      write(reg_at({p, "SIZE"}), 32'hF);
      expect_reg({p, "SIZE"}, 32'd12);
      write(reg_at({p, "SIZE"}), 32'd3);
      expect_reg({p, "SIZE"}, 32'd3);
      check(ctl.ring_size_log2[r] == 4'd3, "ring size to the command processor");
      write(reg_at({p, "HEAD"}), 32'd13);
      expect_reg({p, "HEAD"}, 32'd5);
      write(reg_at({p, "SIZE"}), 32'd12);
      write(reg_at({p, "HEAD"}), 32'hFFFF_FFFF);
      expect_reg({p, "HEAD"}, 32'hFFF);
      check(ctl.ring_head[r] == 12'hFFF, "ring head to the command processor");
      write(reg_at({p, "HEAD"}), 32'd0);
    end
  endtask

  task automatic test_unmapped();
    logic [11:0] holes[$] = '{
        12'h01C,
        12'h030,
        12'h03C,
        12'h054,
        12'h05C,
        12'h06C,
        12'h098,
        12'h0FC,
        12'h248,
        12'h24C,
        12'h2FC,
        12'h0A8,
        12'h0AC,
        12'h0CC,
        12'h0D4,
        12'h3C0,
        12'h3FC,
        12'hFFC,
        12'h002,
        12'h101
    };
    logic [31:0] data;
    logic [1:0] resp;
    foreach (holes[i]) begin
      read_resp(holes[i], data, resp);
      check(resp == AXI_RESP_SLVERR, $sformatf("read of 0x%03h answered SLVERR", holes[i]));
      check_eq(data, 0, $sformatf("read of 0x%03h returns 0", holes[i]));
      write_strb(holes[i], 32'hFFFF_FFFF, 4'hF, resp);
      check(resp == AXI_RESP_SLVERR, $sformatf("write of 0x%03h answered SLVERR", holes[i]));
    end
    expect_reg("CTRL", 32'h1);
    expect_reg("RING0_BASE_LO", 32'hDEAD_BEE0);
  endtask

  task automatic test_shadow();
    write(reg_at("TILE_LIMIT"), 32'd4096);
    write(reg_at("WATCHDOG"), 32'd777);
    expect_reg("TILE_LIMIT_ACTIVE", 32'd0);
    expect_reg("WATCHDOG_ACTIVE", 32'h0001_0000);
    check(ctl.tile_limit == 0 && ctl.watchdog_limit == 32'h0001_0000, "active copies unchanged tx_before commit");
    @(negedge clk);
    ctl.commit = 1'b1;
    @(negedge clk);
    ctl.commit = 1'b0;
    expect_reg("TILE_LIMIT_ACTIVE", 32'd4096);
    expect_reg("WATCHDOG_ACTIVE", 32'd777);
    expect_reg("TILE_LIMIT", 32'd4096);
    check(ctl.tile_limit == 4096 && ctl.watchdog_limit == 777, "active copies drive the command processor");

    // a commit in the cycle of a write takes the old shadow value
    fork
      write(reg_at("TILE_LIMIT"), 32'd100);
      begin
        wait_write_fire();
        ctl.commit = 1'b1;
        @(negedge clk);
        ctl.commit = 1'b0;
      end
    join
    expect_reg("TILE_LIMIT_ACTIVE", 32'd4096);
    expect_reg("TILE_LIMIT", 32'd100);
    @(negedge clk);
    ctl.commit = 1'b1;
    @(negedge clk);
    ctl.commit = 1'b0;
    expect_reg("TILE_LIMIT_ACTIVE", 32'd100);
  endtask

  task automatic test_ring_pulses();
    int before_bell [NUM_RINGS];
    int before_clear[NUM_RINGS];
    for (int r = 0; r < NUM_RINGS; r++) begin
      before_bell[r]  = doorbells[r];
      before_clear[r] = clears[r];
    end
    write(reg_at("RING2_HEAD"), 32'd7);
    write(reg_at("RING2_HEAD"), 32'd8);
    write(reg_at("RING1_STATE"), 32'h8000_0000);
    write(reg_at("RING3_STATE"), 32'h0000_0004);
    write(reg_at("RING0_TAIL"), 32'd3);
    repeat (2) @(negedge clk);
    for (int r = 0; r < NUM_RINGS; r++) begin
      check(doorbells[r] - before_bell[r] == (r == 2 ? 2 : 0), $sformatf("doorbell pulses of ring %0d", r));
      check(clears[r] - before_clear[r] == (r == 1 ? 1 : 0), $sformatf("clear pulses of ring %0d", r));
    end

    // tail and state come from the command processor
    ctl.ring_tail  = '{12'h123, 12'h0FF, 12'h001, 12'hABC};
    ctl.ring_state = '{RING_FAULTED, RING_RUNNING, RING_IDLE, RING_PREEMPTED};
    expect_reg("RING0_TAIL", 32'hABC);
    expect_reg("RING3_TAIL", 32'h123);
    expect_reg("RING0_STATE", 32'd3);
    expect_reg("RING2_STATE", 32'd1);
    expect_reg("RING3_STATE", 32'd4);
    ctl.ring_tail  = '0;
    ctl.ring_state = '{default: RING_IDLE};
  endtask

  task automatic test_irq();
    logic [31:0] data;
    write(reg_at("IRQ_STATUS"), 32'h7FF);
    expect_reg("IRQ_STATUS", 0);
    check(!irq, "irq low with nothing pending");

    @(negedge clk);
    ctl.ring_done = 4'b0100;
    @(negedge clk);
    ctl.ring_done = 4'b0000;
    expect_reg("IRQ_STATUS", 32'h4);
    check(!irq, "irq stays low while the bit is disabled");
    write(reg_at("IRQ_ENABLE"), 32'h4);
    repeat (2) @(negedge clk);
    check(irq, "irq high when an enabled bit is set");
    write(reg_at("IRQ_STATUS"), 32'h3);
    check(irq, "clearing other bits keeps irq");
    write(reg_at("IRQ_STATUS"), 32'h4);
    repeat (2) @(negedge clk);
    check(!irq, "irq falls after W1C");
    expect_reg("IRQ_STATUS", 0);

    // set wins over clear in one cycle
    @(negedge clk);
    ctl.tile_overrun = 1'b1;
    @(negedge clk);
    ctl.tile_overrun = 1'b0;
    fork
      write(reg_at("IRQ_STATUS"), 32'h100);
      begin
        wait_write_fire();
        ctl.tile_overrun = 1'b1;
        @(negedge clk);
        ctl.tile_overrun = 1'b0;
      end
    join
    read(reg_at("IRQ_STATUS"), data);
    check_eq(data & cn_field_mask("IRQ_TILE_OVERRUN"), cn_field_mask("IRQ_TILE_OVERRUN"), "set wins over clear");
    write(reg_at("IRQ_STATUS"), 32'h100);
    expect_reg("IRQ_STATUS", 0);

    // every source
    write(reg_at("IRQ_ENABLE"), 32'h7FF);
    @(negedge clk);
    ctl.ring_done = 4'b1001;
    glb_status.ecc_uncorrectable = 1'b1;
    glb_status.ecc_addr = 15'h5A5A;
    @(negedge clk);
    ctl.ring_done = 4'b0000;
    glb_status.ecc_uncorrectable = 1'b0;
    expect_reg("IRQ_STATUS", 32'h209);
    check(irq, "irq from ring done and ECC");
    write(reg_at("IRQ_STATUS"), 32'h7FF);
    write(reg_at("IRQ_ENABLE"), 32'h0);
  endtask

  task automatic test_fault_record();
    @(negedge clk);
    ctl.fault_valid = 1'b1;
    ctl.fault_code  = FAULT_LOAD_ERROR;
    ctl.fault_ring  = 2'd3;
    ctl.fault_desc  = 40'hAB_1234_5600;
    ctl.fault_addr  = 40'hCD_8765_4320;
    @(negedge clk);
    ctl.fault_valid = 1'b0;
    ctl.fault_code  = FAULT_NONE;
    expect_reg("FAULT_INFO", 32'h8000_0304);
    expect_reg("FAULT_DESC_LO", 32'h1234_5600);
    expect_reg("FAULT_DESC_HI", 32'hAB);
    expect_reg("FAULT_ADDR_LO", 32'h8765_4320);
    expect_reg("FAULT_ADDR_HI", 32'hCD);
    expect_reg("IRQ_STATUS", 32'h80);
    write(reg_at("FAULT_INFO"), 32'h0);
    expect_reg("FAULT_INFO", 32'h0000_0304);
    expect_reg("FAULT_DESC_LO", 32'h1234_5600);
    // a new fault overwrites the record
    @(negedge clk);
    ctl.fault_valid = 1'b1;
    ctl.fault_code  = FAULT_DESC_INVALID;
    ctl.fault_ring  = 2'd1;
    ctl.fault_desc  = 40'h00_0000_0200;
    ctl.fault_addr  = 40'h0;
    @(negedge clk);
    ctl.fault_valid = 1'b0;
    expect_reg("FAULT_INFO", 32'h8000_0102);
    expect_reg("FAULT_ADDR_HI", 32'h0);
    expect_reg("IRQ_STATUS", 32'hA0);
    write(reg_at("IRQ_STATUS"), 32'h7FF);
  endtask

  task automatic test_counters();
    logic [31:0] first;
    logic [31:0] second;
    int corrected;
    int busy;

    // ECC
    corrected = 0;
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      glb_status.ecc_corrected = 5'($urandom_range(0, 31));
      corrected += glb_status.ecc_corrected;
    end
    @(negedge clk);
    glb_status.ecc_corrected = '0;
    glb_status.ecc_uncorrectable = 1'b1;
    glb_status.ecc_addr = 15'h1234;
    @(negedge clk);
    glb_status.ecc_uncorrectable = 1'b0;
    expect_reg("ECC_CORRECTED", corrected);
    expect_reg("ECC_UNCORRECTABLE", 2);
    expect_reg("ECC_LAST_ROW", 32'h1234);

    // events
    busy = 0;
    for (int i = 0; i < 30; i++) begin
      @(negedge clk);
      ctl.layer_done   = i % 10 == 0;
      ctl.tile_done    = i % 3 == 0;
      ctl.tile_overrun = i % 15 == 0;
      ctl.cluster_busy = (i % 4 == 0) ? 8'h00 : 8'(1 << (i % 8));
      if (ctl.cluster_busy != 0) busy++;
    end
    @(negedge clk);
    ctl.layer_done   = 1'b0;
    ctl.tile_done    = 1'b0;
    ctl.tile_overrun = 1'b0;
    ctl.cluster_busy = '0;
    expect_reg("LAYERS_DONE", 3);
    expect_reg("TILES_DONE", 10);
    expect_reg("TILE_OVERRUNS", 4);  // two more from the interrupt test
    expect_reg("BUSY_CYCLES", busy);
    expect_reg("IRQ_STATUS", 32'h300);
    write(reg_at("IRQ_STATUS"), 32'h7FF);

    // cycle counter and snapshot across the 32-bit wrap
    read(reg_at("CYCLE_LO"), first);
    read(reg_at("CYCLE_LO"), second);
    check(second > first, "cycle counter advances");
    expect_reg("CYCLE_HI", 0);
    @(negedge clk);
    force u_dut.u_counters.cycle_low = 32'hFFFF_FF00;
    @(negedge clk);
    release u_dut.u_counters.cycle_low;
    repeat (300) @(negedge clk);
    read(reg_at("CYCLE_LO"), first);
    check(first < 32'd1000, "cycle counter wrapped");
    expect_reg("CYCLE_HI", 1);
  endtask

  task automatic test_semaphores();
    logic [31:0] data;
    int tx_before;

    // port increments
    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      sem_rx.valid = 1'b1;
      sem_rx.index = 4'd3;
      sem_rx.instance_id = 2'd1;
      check(sem_rx.ready, "semaphore port always ready");
    end
    @(negedge clk);
    sem_rx.valid = 1'b0;
    expect_reg("SEM3_COUNT", 5);

    // host signal to the own instance
    write(reg_at("SEM_SIGNAL"), {24'b0, 4'd3, 2'b0, INSTANCE});
    expect_reg("SEM3_COUNT", 6);
    check(tx_count == 1, "own-instance signal stays local");

    // host and port in one cycle are both counted
    fork
      write(reg_at("SEM_SIGNAL"), {24'b0, 4'd3, 2'b0, INSTANCE});
      begin
        wait_write_fire();
        sem_rx.valid = 1'b1;
        sem_rx.index = 4'd3;
        @(negedge clk);
        sem_rx.valid = 1'b0;
      end
    join
    expect_reg("SEM3_COUNT", 8);

    // signal to another instance with back-pressure
    tx_before = tx_count;
    write(reg_at("SEM_SIGNAL"), {24'b0, 4'd9, 2'b0, 2'd1});
    check(sem_tx.valid && sem_tx.instance_id == 2'd1 && sem_tx.index == 4'd9, "remote signal offered");
    fork
      write(reg_at("SEM_SIGNAL"), {24'b0, 4'd10, 2'b0, 2'd3});
      begin
        repeat (20) @(negedge clk);
        check(!axil.b_valid, "second remote signal waits for the port");
        sem_tx.ready = 1'b1;
        while (tx_count < tx_before + 2) @(negedge clk);
        sem_tx.ready = 1'b0;
      end
    join
    check(tx_count == tx_before + 2 && tx_dest == 2'd3 && tx_index == 4'd10, "both remote signals sent in order");
    expect_reg("SEM9_COUNT", 0);

    // saturation and fault
    write(reg_at("IRQ_STATUS"), 32'h7FF);
    for (int i = 0; i < 260; i++) begin
      @(negedge clk);
      sem_rx.valid = 1'b1;
      sem_rx.index = 4'd15;
    end
    @(negedge clk);
    sem_rx.valid = 1'b0;
    read(reg_at("SEM15_COUNT"), data);
    check_eq(data, 32'h1FF, "saturated semaphore with FAULTED");
    read(reg_at("IRQ_STATUS"), data);
    check_eq(data & cn_field_mask("IRQ_SEM_FAULT"), cn_field_mask("IRQ_SEM_FAULT"), "SEM_FAULT raised");
    expect_reg("SEM3_COUNT", 8);
    write(reg_at("SEM_CLEAR"), 32'h0000_8000);
    expect_reg("SEM15_COUNT", 0);
    expect_reg("SEM3_COUNT", 8);
    write(reg_at("SEM_CLEAR"), 32'hFFFF_FFFF);
    expect_reg("SEM3_COUNT", 0);
    write(reg_at("IRQ_STATUS"), 32'h7FF);
    test_cmd_semaphores();
    test_ctx_records();
  endtask

  // context records of preempted layers
  task automatic test_ctx_records();
    for (int r = 0; r < NUM_RINGS; r++) begin
      ctl.ctx_valid[r] = r[0];
      ctl.ctx_saved[r] = r[1];
      ctl.ctx_desc[r]  = {8'(8'hA0 + r), 32'h1234_5600 + 32'(r) * 32'h200};
      ctl.ctx_tile[r]  = 32'h0102_0300 + 32'(r);
      ctl.ctx_index[r] = 12'(12'h7F0 + r);
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      expect_reg($sformatf("CTX%0d_DESC_LO", r), 32'h1234_5600 + 32'(r) * 32'h200);
      expect_reg($sformatf("CTX%0d_DESC_HI", r), 32'(8'hA0 + r));
      expect_reg($sformatf("CTX%0d_TILE", r), 32'h0102_0300 + 32'(r));
      expect_reg($sformatf("CTX%0d_STATE", r), (r[0] ? 32'h0001_0000 : 32'h0) | (r[1] ? 32'h0002_0000 : 32'h0) |
                 32'(12'h7F0 + r));
    end
    write(reg_at("CTX1_STATE"), 32'hFFFF_FFFF);
    expect_reg("CTX1_STATE", 32'h0001_07F1);
    ctl.ctx_valid = '0;
    ctl.ctx_saved = '0;
    ctl.ctx_desc  = '0;
    ctl.ctx_tile  = '0;
    ctl.ctx_index = '0;
  endtask

  // SIGNAL and WAIT entries of the command processor
  task automatic test_cmd_semaphores();
    int tx_before;

    // local increment and a take of part of the count
    @(negedge clk);
    ctl.sem_signal_valid = 1'b1;
    ctl.sem_signal_dest  = INSTANCE;
    ctl.sem_signal_index = 4'd4;
    #1 check(ctl.sem_signal_ready, "local SIGNAL taken at once");
    @(negedge clk);
    check(ctl.sem_count[4] == 8'd1 && ctl.sem_faulted[4] == 1'b0, "local SIGNAL counted");
    ctl.sem_signal_valid = 1'b0;
    ctl.sem_take_valid   = 1'b1;
    ctl.sem_take_index   = 4'd4;
    ctl.sem_take_count   = 8'd2;
    #1 check(!ctl.sem_take_done, "WAIT above the count is not taken");
    sem_rx.valid = 1'b1;
    sem_rx.index = 4'd4;
    @(negedge clk);
    sem_rx.valid = 1'b0;
    #1 check(ctl.sem_take_done, "WAIT taken once the count is reached");
    @(negedge clk);
    ctl.sem_take_valid = 1'b0;
    check(ctl.sem_count[4] == 8'd0, "count subtracted");
    expect_reg("SEM4_COUNT", 0);

    // a take and an increment in one cycle both count
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      sem_rx.valid = 1'b1;
      sem_rx.index = 4'd4;
    end
    @(negedge clk);
    sem_rx.valid         = 1'b1;
    ctl.sem_take_valid   = 1'b1;
    ctl.sem_take_count   = 8'd2;
    #1 check(ctl.sem_take_done, "WAIT of 2 from 3 taken");
    @(negedge clk);
    sem_rx.valid       = 1'b0;
    ctl.sem_take_valid = 1'b0;
    expect_reg("SEM4_COUNT", 2);

    // a clear in the cycle of a take wins
    fork
      write(reg_at("SEM_CLEAR"), 32'h0000_0010);
      begin
        wait_write_fire();
        ctl.sem_take_valid = 1'b1;
        ctl.sem_take_count = 8'd1;
        #1 check(!ctl.sem_take_done, "clear wins over a WAIT in the same cycle");
        @(negedge clk);
        ctl.sem_take_valid = 1'b0;
      end
    join
    expect_reg("SEM4_COUNT", 0);

    // remote SIGNAL through the port, after a host signal offered first
    tx_before = tx_count;
    write(reg_at("SEM_SIGNAL"), {24'b0, 4'd2, 2'b0, 2'd1});
    @(negedge clk);
    ctl.sem_signal_valid = 1'b1;
    ctl.sem_signal_dest  = 2'd3;
    ctl.sem_signal_index = 4'd11;
    #1 check(!ctl.sem_signal_ready, "remote SIGNAL waits while the port holds a host signal");
    sem_tx.ready = 1'b1;
    while (!ctl.sem_signal_ready) @(negedge clk);
    @(negedge clk);
    ctl.sem_signal_valid = 1'b0;
    while (tx_count < tx_before + 2) @(negedge clk);
    sem_tx.ready = 1'b0;
    check(tx_dest == 2'd3 && tx_index == 4'd11, "remote SIGNAL sent after the host signal");
    expect_reg("SEM11_COUNT", 0);

    // a faulted semaphore is never taken
    for (int i = 0; i < 256; i++) begin
      @(negedge clk);
      sem_rx.valid = 1'b1;
      sem_rx.index = 4'd6;
    end
    @(negedge clk);
    sem_rx.valid       = 1'b0;
    ctl.sem_take_valid = 1'b1;
    ctl.sem_take_index = 4'd6;
    ctl.sem_take_count = 8'd1;
    #1 check(ctl.sem_faulted[6] && !ctl.sem_take_done, "faulted semaphore not taken");
    @(negedge clk);
    ctl.sem_take_valid = 1'b0;
    write(reg_at("SEM_CLEAR"), 32'hFFFF_FFFF);
    write(reg_at("IRQ_STATUS"), 32'h7FF);
  endtask

  task automatic test_status();
    write(reg_at("CTRL"), 32'h1);
    ctl.idle = 1'b0;
    glb_status.init_done = 1'b0;
    expect_reg("STATUS", 0);
    check(!ctl.glb_ready, "glb_ready follows init_done low");
    glb_status.init_done = 1'b1;
    ctl.idle = 1'b1;
    expect_reg("STATUS", 32'h3);
    check(ctl.glb_ready, "glb_ready follows init_done high");
    write(reg_at("CTRL"), 32'h3);
    expect_reg("STATUS", 32'h7);
    ctl.idle = 1'b0;
    expect_reg("STATUS", 32'h2);
    write(reg_at("CTRL"), 32'h0);
  endtask

  task automatic test_reset_mid_traffic();
    // reset while a write waits for its response and a read is in flight
    fork
      begin
        @(negedge clk);
        axil.aw_valid = 1'b1;
        axil.aw_addr  = reg_at("CTRL");
        axil.w_valid  = 1'b1;
        axil.w_data   = 32'h1;
        axil.w_strb   = 4'hF;
        axil.ar_valid = 1'b1;
        axil.ar_addr  = reg_at("ID");
        @(negedge clk);
        axil.aw_valid = 1'b0;
        axil.w_valid  = 1'b0;
        axil.ar_valid = 1'b0;
        sem_rx.valid  = 1'b1;
        sem_rx.index  = 4'd1;
        repeat (2) @(negedge clk);
      end
    join
    check(axil.b_valid && axil.r_valid, "responses pending tx_before reset");
    reset_dut(3);
    @(negedge clk);
    check(!axil.b_valid && !axil.r_valid, "pending responses abandoned by reset");
    expect_reg("CTRL", 0);
    expect_reg("SEM1_COUNT", 0);
    expect_reg("WATCHDOG_ACTIVE", 32'h0001_0000);
  endtask

  task automatic test_inject();
    logic [31:0] data;
    logic [38:0] expected_mask;

    check(!glb_status.inject_arm, "injector off after reset");
    write(reg_at("ECC_INJECT_ROW"), 32'hFFFF_9ABC);
    expect_reg("ECC_INJECT_ROW", 32'h1ABC);
    write(reg_at("ECC_INJECT_CTRL"), 32'hFFE4_C50B);  // arm, double, lane 2, bits 5 and 36
    expect_reg("ECC_INJECT_CTRL", 32'h0024_050B);
    expected_mask = (39'(1) << 5) | (39'(1) << 36);
    check(glb_status.inject_arm && glb_status.inject_row == 15'h1ABC && glb_status.inject_lane == 2'd2,
          "armed injection reaches the GLB");
    check(glb_status.inject_mask == expected_mask, $sformatf("double mask %h", glb_status.inject_mask));

    // firing clears ARM only
    @(negedge clk);
    glb_status.inject_fired = 1'b1;
    @(negedge clk);
    glb_status.inject_fired = 1'b0;
    @(negedge clk);
    check(!glb_status.inject_arm, "fired injection disarms");
    expect_reg("ECC_INJECT_CTRL", 32'h0024_050A);

    // single bit, check bit, and bit numbers past the code word
    write(reg_at("ECC_INJECT_CTRL"), 32'h0026_2605);  // arm, lane 1, bit 38, DOUBLE clear
    check(glb_status.inject_mask == 39'(1) << 38 && glb_status.inject_lane == 2'd1, "single check-bit mask");
    write(reg_at("ECC_INJECT_CTRL"), 32'h0027_2703);  // bits 39 both, double
    check(glb_status.inject_mask == '0 && glb_status.inject_arm, "bits past the code word flip nothing");
    write(reg_at("ECC_INJECT_CTRL"), 32'h0001_0103);  // equal bits flip one
    check(glb_status.inject_mask == 39'(2), "equal bits give one flip");

    // disarm by write
    write(reg_at("ECC_INJECT_CTRL"), 32'h0);
    check(!glb_status.inject_arm, "ARM written 0 disarms");

    // an arming write in the cycle of a firing is kept
    write(reg_at("ECC_INJECT_CTRL"), 32'h0000_0101);
    fork
      write(reg_at("ECC_INJECT_CTRL"), 32'h0000_0201);
      begin
        wait_write_fire();
        glb_status.inject_fired = 1'b1;
        @(negedge clk);
        glb_status.inject_fired = 1'b0;
      end
    join
    check(glb_status.inject_arm && glb_status.inject_mask == 39'(4), "new arming wins over the firing");
    write(reg_at("ECC_INJECT_CTRL"), 32'h0);
    read(reg_at("ECC_INJECT_CTRL"), data);
    check_eq(data, 32'h0, "injector control cleared");
  endtask

  task automatic test_scrub();
    logic [31:0] data;
    int corrected;
    int uncorrectable;

    check(!glb_status.scrub_enable && glb_status.scrub_interval == 24'h100, "scrub off with its reset interval");
    write(reg_at("SCRUB_INTERVAL"), 32'hFF12_3456);
    expect_reg("SCRUB_INTERVAL", 32'h0012_3456);
    check(glb_status.scrub_interval == 24'h12_3456, "interval reaches the GLB");
    write(reg_at("SCRUB_CTRL"), 32'hFFFF_FFFF);
    expect_reg("SCRUB_CTRL", 32'h1);
    check(glb_status.scrub_enable, "enable reaches the GLB");

    // status
    glb_status.init_done   = 1'b0;
    glb_status.scrub_row   = 11'h5A3;
    glb_status.scrub_visit = 1'b1;
    expect_reg("SCRUB_STATUS", 32'h0002_05A3);
    glb_status.init_done = 1'b1;
    expect_reg("SCRUB_STATUS", 32'h0003_05A3);
    glb_status.scrub_visit = 1'b0;
    expect_reg("SCRUB_STATUS", 32'h0001_05A3);

    // passes and row counts
    corrected = 0;
    uncorrectable = 0;
    write(reg_at("IRQ_STATUS"), cn_field_mask("IRQ_ALL"));
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      glb_status.scrub_pass          = i % 7 == 0;
      glb_status.scrub_corrected     = 5'($urandom_range(0, 16));
      glb_status.scrub_uncorrectable = (i == 13 || i == 29) ? 5'(1 + i % 3) : '0;
      glb_status.scrub_error_row     = 15'(i * 31);
      corrected += glb_status.scrub_corrected;
      uncorrectable += glb_status.scrub_uncorrectable;
    end
    @(negedge clk);
    glb_status.scrub_pass          = 1'b0;
    glb_status.scrub_corrected     = '0;
    glb_status.scrub_uncorrectable = '0;
    glb_status.scrub_error_row     = '0;
    expect_reg("SCRUB_PASSES", 6);
    expect_reg("SCRUB_CORRECTED", corrected);
    expect_reg("SCRUB_UNCORRECTABLE", uncorrectable);
    expect_reg("SCRUB_LAST_ROW", 29 * 31);
    read(reg_at("IRQ_STATUS"), data);
    check_eq(data, cn_field_mask("IRQ_SCRUB"), "scrub finding sets only SCRUB_ERROR");
    expect_reg("ECC_UNCORRECTABLE", 2);

    // saturation
    force u_dut.scrub_corrected = 32'hFFFF_FFFE;
    @(negedge clk);
    release u_dut.scrub_corrected;
    glb_status.scrub_corrected = 5'd16;
    @(negedge clk);
    glb_status.scrub_corrected = '0;
    expect_reg("SCRUB_CORRECTED", 32'hFFFF_FFFF);
    force u_dut.scrub_uncorrectable = 32'hFFFF_FFFE;
    @(negedge clk);
    release u_dut.scrub_uncorrectable;
    glb_status.scrub_uncorrectable = 5'd3;
    @(negedge clk);
    glb_status.scrub_uncorrectable = '0;
    expect_reg("SCRUB_UNCORRECTABLE", 32'hFFFF_FFFF);

    force u_dut.u_counters.ecc_corrected = 32'hFFFF_FFF0;
    @(negedge clk);
    release u_dut.u_counters.ecc_corrected;
    glb_status.ecc_corrected = 5'd31;
    @(negedge clk);
    glb_status.ecc_corrected = '0;
    expect_reg("ECC_CORRECTED", 32'hFFFF_FFFF);
    force u_dut.u_counters.ecc_uncorrectable = 32'hFFFF_FFFF;
    @(negedge clk);
    release u_dut.u_counters.ecc_uncorrectable;
    glb_status.ecc_uncorrectable = 1'b1;
    glb_status.ecc_addr = 15'h0ABC;
    repeat (2) @(negedge clk);
    glb_status.ecc_uncorrectable = 1'b0;
    expect_reg("ECC_UNCORRECTABLE", 32'hFFFF_FFFF);
    expect_reg("ECC_LAST_ROW", 32'h0ABC);

    write(reg_at("IRQ_STATUS"), cn_field_mask("IRQ_ALL"));
    write(reg_at("SCRUB_CTRL"), 32'h0);
    check(!glb_status.scrub_enable, "scrub disabled");
  endtask

  // PERFORMANCE COUNTERS
  typedef logic [63:0] perf_values_t[24];

  task automatic read_perf(input int index, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    read(12'(32'h300 + 8 * index), low);
    read(12'(32'h304 + 8 * index), high);
    value = {high, low};
  endtask

  // ring 0 commits, its first GLB write follows, and PERF_FIRST_WRITE_MAX is read
  task automatic first_write_after_commit(output logic [63:0] value);
    ctl.commit = 1'b1;
    ctl.commit_ring = 2'd0;
    @(negedge clk);
    ctl.commit = 1'b0;
    perf.glb_write = 1'b1;
    @(negedge clk);
    perf.glb_write = 1'b0;
    ctl.ring_state = '{default: RING_IDLE};
    repeat (3) @(negedge clk);
    read_perf(23, value);
  endtask

  int   tb_first;
  int   tb_first_max;
  logic tb_first_armed;
  logic tb_first_committed;
  logic tb_first_running;

  // ring 2 gives way to ring 0, ended by a GLB write once ring 0 has committed
  always @(posedge clk) begin
    if (rst_n) begin
      if (tb_first_armed && tb_first_committed && (perf.glb_write || ctl.cluster_busy != '0)) begin
        if (tb_first > tb_first_max) tb_first_max = tb_first;
        tb_first_armed = 1'b0;
      end else if (!tb_first_armed && ctl.ring_state[2] == RING_RUNNING && ctl.ring_head[0] != ctl.ring_tail[0]) begin
        tb_first_armed     = 1'b1;
        tb_first_committed = 1'b0;
        tb_first           = 1;
      end else if (tb_first_armed && !tb_first_committed && ctl.ring_state[2] == RING_RUNNING && !tb_first_running) begin
        tb_first_armed = 1'b0;
      end else if (tb_first_armed) begin
        if (ctl.commit && ctl.commit_ring < 2'd2) tb_first_committed = 1'b1;
        tb_first++;
      end
      tb_first_running = ctl.ring_state[2] == RING_RUNNING;
    end
  end

  int   tb_latency;
  int   tb_latency_max;
  int   tb_preemptions;
  logic tb_preempted;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctl.ring_state[2] == RING_PREEMPTED && !tb_preempted) begin
        tb_preemptions++;
        if (tb_latency > tb_latency_max) tb_latency_max = tb_latency;
      end
      if (ctl.ring_state[2] == RING_YIELDING || (ctl.ring_state[2] == RING_RUNNING &&
                                                  (ctl.ring_head[0] != ctl.ring_tail[0] || tb_latency != 0))) begin
        tb_latency++;
      end else if (!(ctl.ring_state[2] inside {RING_RUNNING, RING_YIELDING})) begin
        tb_latency = 0;
      end
      tb_preempted = ctl.ring_state[2] == RING_PREEMPTED;
    end
  end

  task automatic test_perf();
    perf_values_t expected;
    logic [63:0] value;
    logic [63:0] first;
    int outstanding;
    int events;

    write(reg_at("PERF_CLEAR"), 32'h1);
    for (int i = 0; i < 24; i++) expected[i] = '0;
    outstanding = 0;
    events = 200 + $urandom_range(0, 100);

    for (int c = 0; c < events; c++) begin
      @(negedge clk);
      ctl.cluster_busy             = 8'($urandom);
      perf.step                    = 8'($urandom) & ctl.cluster_busy;
      perf.stall_input             = 8'($urandom) & ctl.cluster_busy & ~perf.step;
      perf.stall_drain             = 8'($urandom) & ctl.cluster_busy & ~perf.step & ~perf.stall_input;
      ctl.stall_load               = $urandom_range(0, 3) == 0;
      ctl.stall_store              = !ctl.stall_load && $urandom_range(0, 3) == 0;
      perf.read_beat               = $urandom_range(0, 1);
      perf.write_beat              = $urandom_range(0, 1);
      perf.read_issue              = outstanding < 64 && $urandom_range(0, 2) != 0;
      perf.read_finish             = outstanding > 0 && $urandom_range(0, 2) == 0;
      ctl.layer_done               = $urandom_range(0, 30) == 0;
      ctl.tile_done                = $urandom_range(0, 5) == 0;
      glb_status.ecc_corrected     = $urandom_range(0, 9) == 0 ? 5'($urandom_range(1, 16)) : '0;
      glb_status.ecc_uncorrectable = $urandom_range(0, 20) == 0;
      for (int n = 0; n < 8; n++) expected[1+n] += 64'(ctl.cluster_busy[n]);
      expected[9] += 64'($countones(perf.step));
      expected[10] += 64'($countones(perf.stall_input));
      expected[11] += 64'($countones(perf.stall_drain));
      expected[12] += 64'(ctl.stall_load);
      expected[13] += 64'(ctl.stall_store);
      expected[14] += 32 * 64'(perf.read_beat);
      expected[15] += 32 * 64'(perf.write_beat);
      outstanding += int'(perf.read_issue) - int'(perf.read_finish);
      if (64'(outstanding) > expected[16]) expected[16] = 64'(outstanding);
      expected[17] += 64'(ctl.layer_done);
      expected[18] += 64'(ctl.tile_done);
      expected[21] += 64'(glb_status.ecc_corrected);
      expected[22] += 64'(glb_status.ecc_uncorrectable);
    end
    @(negedge clk);
    idle_events();

    // A read accepted in the next cycle may miss the last events, so the
    // earliest read is placed exactly two cycles after the last event.
    @(negedge clk);

    // the maximum follows the count one cycle later, so the last value counts too
    for (int i = 1; i < 23; i++) begin
      if (i == 19 || i == 20) continue;
      read_perf(i, value);
      check(value == expected[i], $sformatf("PERF%0d seen %0d expected %0d", i, value, expected[i]));
    end
    read_perf(0, value);
    check(value > 64'(events) && value < 64'(events + 5000), $sformatf("PERF_CYCLES %0d after clear", value));
    perf.read_finish = 1'b0;
    while (outstanding > 0) begin
      @(negedge clk);
      perf.read_finish = 1'b1;
      outstanding--;
    end
    @(negedge clk);
    perf.read_finish = 1'b0;

    // snapshot and carry across the 32-bit wrap, with another counter read between
    force u_dut.u_perf.count_low[9] = 32'hFFFF_FFF0;
    @(negedge clk);
    release u_dut.u_perf.count_low[9];
    repeat (3) begin
      @(negedge clk);
      perf.step = 8'hFF;
    end
    @(negedge clk);
    perf.step = '0;
    repeat (4) @(negedge clk);
    read(12'h348, value[31:0]);
    read_perf(10, first);
    read(12'h34C, value[63:32]);
    check(value == 64'h1_0000_0008 + (expected[9] & 64'hFFFF_FFFF_0000_0000), $sformatf(
          "MAC_ACTIVE across the wrap reads %h", value));

    // preemption latency from the ring registers and states
    tb_latency = 0;
    tb_latency_max = 0;
    tb_preemptions = 0;
    tb_preempted = 1'b0;
    write(reg_at("RING0_SIZE"), 32'h4);
    ctl.ring_state = '{RING_IDLE, RING_RUNNING, RING_IDLE, RING_IDLE};
    repeat (10) @(negedge clk);
    write(reg_at("RING0_HEAD"), 32'h3);
    repeat (37) @(negedge clk);
    ctl.ring_state = '{RING_IDLE, RING_YIELDING, RING_RUNNING, RING_IDLE};
    repeat (6) @(negedge clk);
    ctl.ring_state = '{RING_IDLE, RING_PREEMPTED, RING_RUNNING, RING_IDLE};
    repeat (5) @(negedge clk);
    ctl.ring_state = '{RING_IDLE, RING_RUNNING, RING_IDLE, RING_IDLE};
    repeat (12) @(negedge clk);
    ctl.ring_state = '{RING_IDLE, RING_PREEMPTED, RING_IDLE, RING_IDLE};
    repeat (3) @(negedge clk);
    ctl.ring_state = '{default: RING_IDLE};
    write(reg_at("RING0_HEAD"), 32'h0);
    write(reg_at("RING0_SIZE"), 32'h0);
    read_perf(19, value);
    check(value == 2 && tb_preemptions == 2, $sformatf("PERF_PREEMPTIONS %0d", value));
    read_perf(20, value);
    check(value == 64'(tb_latency_max) && tb_latency_max > 40, $sformatf(
          "PERF_PREEMPT_MAX %0d expected %0d", value, tb_latency_max));

    // first GLB write of the preempting layer; a commit of ring 2 itself and a
    // write before ring 0 commits do not end it, and a resume drops it
    write(reg_at("PERF_CLEAR"), 32'h1);
    tb_first_armed   = 1'b0;
    tb_first_running = 1'b0;
    tb_first_max     = 0;
    write(reg_at("RING0_SIZE"), 32'h4);
    ctl.ring_state = '{RING_IDLE, RING_RUNNING, RING_IDLE, RING_IDLE};
    repeat (4) @(negedge clk);
    write(reg_at("RING0_HEAD"), 32'h1);
    repeat (20) @(negedge clk);
    perf.glb_write = 1'b1;
    ctl.commit = 1'b1;
    ctl.commit_ring = 2'd2;
    @(negedge clk);
    perf.glb_write = 1'b0;
    ctl.commit = 1'b0;
    repeat (30) @(negedge clk);
    ctl.ring_state = '{RING_IDLE, RING_PREEMPTED, RING_IDLE, RING_RUNNING};
    repeat (9) @(negedge clk);
    ctl.commit = 1'b1;
    ctl.commit_ring = 2'd0;
    @(negedge clk);
    ctl.commit = 1'b0;
    repeat (40) @(negedge clk);
    perf.glb_write = 1'b1;
    @(negedge clk);
    perf.glb_write = 1'b0;
    repeat (3) @(negedge clk);
    read_perf(23, value);
    check(value == 64'(tb_first_max) && tb_first_max > 100 && tb_first_max < 110, $sformatf(
          "PERF_FIRST_WRITE_MAX %0d expected %0d", value, tb_first_max));

    ctl.ring_state = '{RING_IDLE, RING_RUNNING, RING_IDLE, RING_IDLE};
    write(reg_at("RING0_HEAD"), 32'h2);
    repeat (200) @(negedge clk);
    ctl.ring_state = '{RING_IDLE, RING_PREEMPTED, RING_IDLE, RING_RUNNING};
    repeat (5) @(negedge clk);
    ctl.ring_state = '{RING_IDLE, RING_RUNNING, RING_IDLE, RING_IDLE};
    repeat (5) @(negedge clk);
    first_write_after_commit(value);
    check(value == 64'(tb_first_max) && value < 110, $sformatf("PERF_FIRST_WRITE_MAX kept %0d after a resume", value));

    // first-write latency saturation
    write(reg_at("PERF_CLEAR"), 32'h1);
    ctl.ring_state = '{RING_IDLE, RING_RUNNING, RING_IDLE, RING_IDLE};
    repeat (4) @(negedge clk);
    write(reg_at("RING0_HEAD"), 32'h3);
    repeat (10) @(negedge clk);
    // The latency needs 2^32 cycles to reach its top, so it is forced close to it.
    force u_dut.u_perf.first_latency = 32'hFFFF_FFF0;
    @(negedge clk);
    release u_dut.u_perf.first_latency;
    repeat (40) @(negedge clk);
    first_write_after_commit(value);
    check(value == 64'hFFFF_FFFF, $sformatf("PERF_FIRST_WRITE_MAX %0h holds at the top of the latency", value));
    tb_first_armed = 1'b0;
    write(reg_at("RING0_HEAD"), 32'h0);
    write(reg_at("RING0_SIZE"), 32'h0);

    // clear
    write(reg_at("PERF_CLEAR"), 32'h1);
    for (int i = 1; i < 24; i++) begin
      read_perf(i, value);
      check(value == 0, $sformatf("PERF%0d cleared", i));
    end
    read_perf(0, value);
    check(value < 64'd2000, "PERF_CYCLES restarts at the clear");
  endtask

  task automatic idle_events();
    ctl.cluster_busy             = '0;
    ctl.stall_load               = 1'b0;
    ctl.stall_store              = 1'b0;
    ctl.layer_done               = 1'b0;
    ctl.tile_done                = 1'b0;
    perf.step                    = '0;
    perf.stall_input             = '0;
    perf.stall_drain             = '0;
    perf.read_issue              = 1'b0;
    perf.read_beat               = 1'b0;
    perf.read_finish             = 1'b0;
    perf.write_beat              = 1'b0;
    perf.glb_write               = 1'b0;
    ctl.commit                   = 1'b0;
    glb_status.ecc_corrected     = '0;
    glb_status.ecc_uncorrectable = 1'b0;
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    int seed;
    passed   = 0;
    failed   = 0;
    tx_count = 0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      doorbells[r] = 0;
      clears[r] = 0;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    idle_inputs();
    reset_dut(4);

    back_pressure = 50;
    $display("-- reset_values");
    test_reset_values();
    $display("-- first_cycle_access");
    test_first_cycle_access();
    $display("-- read_write");
    test_read_write();
    $display("-- unmapped");
    test_unmapped();
    $display("-- shadow");
    test_shadow();
    $display("-- ring_pulses");
    test_ring_pulses();
    $display("-- irq");
    test_irq();
    $display("-- fault_record");
    test_fault_record();
    $display("-- counters");
    test_counters();
    $display("-- semaphores");
    test_semaphores();
    $display("-- status");
    test_status();
    $display("-- inject");
    test_inject();
    $display("-- scrub");
    test_scrub();
    $display("-- perf");
    test_perf();
    back_pressure = 0;
    $display("-- read_write");
    test_read_write();
    $display("-- reset_mid_traffic");
    test_reset_mid_traffic();
    back_pressure = 80;
    $display("-- reset_values");
    test_reset_values();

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
