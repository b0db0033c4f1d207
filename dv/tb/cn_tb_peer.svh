// Semaphore traffic of a second instance.
class cn_tb_peer;

  typedef struct {
    bit [1:0] src;
    bit [3:0] index;
  } send_t;

  typedef struct {
    longint unsigned cycle;
    bit [1:0]        dest;
    bit [3:0]        index;
  } receipt_t;

  virtual cn_tb_sem_if vif;
  int unsigned max_delay;
  int unsigned tx_count[4][16];  // increments seen, by destination and index
  send_t sends[$];
  receipt_t receipts[$];  // every increment received since reset, oldest first

  int unsigned tx_wait;
  int unsigned rx_wait;
  bit tx_ready;
  bit rx_valid;
  bit [1:0] rx_src;
  bit [3:0] rx_index;

  function new(virtual cn_tb_sem_if vif);
    this.vif  = vif;
    max_delay = 4;
    abandon();
  endfunction

  function automatic void abandon();
    foreach (tx_count[d, i]) tx_count[d][i] = 0;
    sends.delete();
    receipts.delete();
    tx_wait  = 0;
    rx_wait  = 0;
    tx_ready = 1'b0;
    rx_valid = 1'b0;
    rx_src   = '0;
    rx_index = '0;
  endfunction

  function automatic void send(input bit [1:0] src, input bit [3:0] index);
    send_t item;
    item.src   = src;
    item.index = index;
    sends.push_back(item);
  endfunction

  function automatic void drive();
    vif.tx_ready = tx_ready;
    vif.rx_valid = rx_valid;
    vif.rx_src   = rx_src;
    vif.rx_index = rx_index;
  endfunction

  task automatic run();
    drive();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        abandon();
      end else begin

        // receive
        if (vif.tx_valid && vif.tx_ready) begin
          receipt_t receipt;
          receipt.cycle = cycle;
          receipt.dest  = vif.tx_dest;
          receipt.index = vif.tx_index;
          receipts.push_back(receipt);
          tx_count[vif.tx_dest][vif.tx_index]++;
          tx_wait = $urandom_range(max_delay, 0);
        end else if (vif.tx_valid && tx_wait > 0) begin
          tx_wait--;
        end
        tx_ready = tx_wait == 0;

        // send
        if (vif.rx_valid && vif.rx_ready) begin
          void'(sends.pop_front());
          rx_valid = 1'b0;
          rx_wait  = $urandom_range(max_delay, 0);
        end
        if (!rx_valid && sends.size() > 0) begin
          if (rx_wait > 0) begin
            rx_wait--;
          end else begin
            rx_valid = 1'b1;
            rx_src   = sends[0].src;
            rx_index = sends[0].index;
          end
        end
      end
      @(posedge vif.clk);
      #1;
      drive();
    end
  endtask

endclass
