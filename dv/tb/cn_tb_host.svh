// AXI4-Lite master standing in for the host CPU.
class cn_tb_host;

  virtual cn_tb_axil_if vif;
  int unsigned max_delay;  // cycles between AW and W, and before BREADY or RREADY
  int unsigned timeout;  // cycles an access may take
  longint unsigned write_accepted;  // cycle of the later of AW and W of the last write
  longint unsigned read_accepted;  // cycle of the AR handshake of the last read

  function new(virtual cn_tb_axil_if vif);
    this.vif  = vif;
    max_delay = 3;
    timeout   = 10000;
    idle();
  endfunction

  function automatic void idle();
    vif.aw_valid = 1'b0;
    vif.aw_addr  = '0;
    vif.w_valid  = 1'b0;
    vif.w_data   = '0;
    vif.w_strb   = '0;
    vif.b_ready  = 1'b0;
    vif.ar_valid = 1'b0;
    vif.ar_addr  = '0;
    vif.r_ready  = 1'b0;
  endfunction

  // Every access starts and ends just after a rising edge.
  task automatic next_cycle();
    @(posedge vif.clk);
    #1;
  endtask

  task automatic write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb, output bit [1:0] resp);
    int unsigned aw_wait;
    int unsigned w_wait;
    int unsigned b_wait;
    bit aw_done;
    bit w_done;
    bit b_done;
    int unsigned cycles;
    aw_wait = 0;
    w_wait  = 0;
    if ($urandom_range(1, 0) == 1) aw_wait = $urandom_range(max_delay, 0);
    else w_wait = $urandom_range(max_delay, 0);
    b_wait = $urandom_range(max_delay, 0);
    aw_done = 1'b0;
    w_done = 1'b0;
    b_done = 1'b0;
    resp = RESP_OKAY;
    cycles = 0;
    while (!b_done) begin
      vif.aw_valid = !aw_done && aw_wait == 0;
      vif.aw_addr  = addr;
      vif.w_valid  = !w_done && w_wait == 0;
      vif.w_data   = data;
      vif.w_strb   = strb;
      vif.b_ready  = b_wait == 0;
      @(negedge vif.clk);
      if (vif.aw_valid && vif.aw_ready) aw_done = 1'b1;
      if (vif.w_valid && vif.w_ready) w_done = 1'b1;
      if ((vif.aw_valid && vif.aw_ready || vif.w_valid && vif.w_ready) && aw_done && w_done) begin
        write_accepted = cycle;
        if (strb == 4'hF) points.csr_write(addr, data);
      end
      if (vif.b_valid && vif.b_ready) begin
        check(aw_done && w_done, $sformatf("host write %03h: B before AW and W", addr));
        b_done = 1'b1;
        resp   = vif.b_resp;
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      if (vif.b_valid && b_wait > 0) b_wait--;
      cycles++;
      if (cycles > timeout) abort_run($sformatf("host write %03h: no response in %0d cycles", addr, timeout));
      next_cycle();
    end
    idle();
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int unsigned r_wait;
    bit ar_done;
    bit r_done;
    int unsigned cycles;
    r_wait = $urandom_range(max_delay, 0);
    ar_done = 1'b0;
    r_done = 1'b0;
    data = '0;
    resp = RESP_OKAY;
    cycles = 0;
    while (!r_done) begin
      vif.ar_valid = !ar_done;
      vif.ar_addr  = addr;
      vif.r_ready  = r_wait == 0;
      @(negedge vif.clk);
      if (vif.ar_valid && vif.ar_ready) begin
        ar_done = 1'b1;
        read_accepted = cycle;
      end
      if (vif.r_valid && vif.r_ready) begin
        r_done = 1'b1;
        data   = vif.r_data;
        resp   = vif.r_resp;
        if (resp == RESP_OKAY) points.csr_read(addr, data);
      end
      if (vif.r_valid && r_wait > 0) r_wait--;
      cycles++;
      if (cycles > timeout) abort_run($sformatf("host read %03h: no response in %0d cycles", addr, timeout));
      next_cycle();
    end
    idle();
  endtask

  // Write and read issued in the same cycle. The cycles of the AR handshake
  // and of the later of the AW and W handshakes tell the order they were accepted.
  task automatic write_read(input bit [11:0] write_addr, input bit [31:0] write_data, input bit [11:0] read_addr,
                            output bit [31:0] read_data, output bit [1:0] write_resp, output bit [1:0] read_resp,
                            output longint unsigned write_cycle, output longint unsigned read_cycle);
    bit aw_done;
    bit w_done;
    bit b_done;
    bit ar_done;
    bit r_done;
    int unsigned cycles;
    aw_done = 1'b0;
    w_done = 1'b0;
    b_done = 1'b0;
    ar_done = 1'b0;
    r_done = 1'b0;
    read_data = '0;
    write_resp = RESP_OKAY;
    read_resp = RESP_OKAY;
    write_cycle = 0;
    read_cycle = 0;
    cycles = 0;
    while (!(b_done && r_done)) begin
      vif.aw_valid = !aw_done;
      vif.aw_addr  = write_addr;
      vif.w_valid  = !w_done;
      vif.w_data   = write_data;
      vif.w_strb   = 4'hF;
      vif.b_ready  = !b_done;
      vif.ar_valid = !ar_done;
      vif.ar_addr  = read_addr;
      vif.r_ready  = !r_done;
      @(negedge vif.clk);
      if (vif.aw_valid && vif.aw_ready) aw_done = 1'b1;
      if (vif.w_valid && vif.w_ready) w_done = 1'b1;
      if ((vif.aw_valid && vif.aw_ready || vif.w_valid && vif.w_ready) && aw_done && w_done) begin
        write_cycle = cycle;
        points.csr_write(write_addr, write_data);
      end
      if (vif.ar_valid && vif.ar_ready) begin
        ar_done = 1'b1;
        read_cycle = cycle;
      end
      if (vif.b_valid && vif.b_ready) begin
        b_done = 1'b1;
        write_resp = vif.b_resp;
      end
      if (vif.r_valid && vif.r_ready) begin
        r_done = 1'b1;
        read_data = vif.r_data;
        read_resp = vif.r_resp;
        if (read_resp == RESP_OKAY) points.csr_read(read_addr, read_data);
      end
      cycles++;
      if (cycles > timeout) abort_run($sformatf("host write %03h and read %03h: no response", write_addr, read_addr));
      next_cycle();
    end
    idle();
  endtask

endclass
