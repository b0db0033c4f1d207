// One semaphore increment per handshake between instances.
interface cn_sem_if;
  logic       valid;
  logic       ready;
  logic [1:0] instance_id;  // destination on transmit, source on receive
  logic [3:0] index;

  modport sender(output valid, instance_id, index, input ready);
  modport receiver(input valid, instance_id, index, output ready);
endinterface
