interface mv_weight_if;
  import mv_pkg::*;

  // exact class-queue state from the queue manager
  len_t class_len[NumPorts][NumClasses];
  logic [NumPorts-1:0][NumClasses-1:0] head_change;

  // class keys from the weight generator
  key_t class_key[NumPorts][NumClasses];

  modport voq(output class_len, output head_change, input class_key);
  modport weight(input class_len, input head_change, output class_key);
endinterface
