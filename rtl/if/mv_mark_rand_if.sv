interface mv_mark_rand_if;
  import mv_pkg::*;

  // random number of each output for this slot's dequeue
  mark_rand_t value[NumPorts];

  modport rng(output value);
  modport voq(input value);
endinterface
