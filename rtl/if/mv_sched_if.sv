interface mv_sched_if;
  import mv_pkg::*;

  // tiles to scheduler, [input][output]
  len_t voq_len[NumPorts][NumPorts];
  key_t voq_key[NumPorts][NumPorts];
  port_mask_t fenced;

  // primary match of the committing engine, PhMatch
  port_mask_t match_valid;
  port_t match_out[NumPorts];

  // fanout-extension candidates, PhBind
  port_mask_t ext_cand[NumPorts];

  // final commit, PhCommit
  port_mask_t commit_valid;
  port_mask_t commit_bitmap[NumPorts];

  // crossbar source per output, PhCommit
  port_mask_t src_valid;
  port_t src[NumPorts];

  modport sched(
      input voq_len,
      input voq_key,
      input fenced,
      output match_valid,
      output match_out,
      input ext_cand,
      output commit_valid,
      output commit_bitmap,
      output src_valid,
      output src
  );
  modport voq(
      output voq_len,
      input match_valid,
      input match_out,
      output ext_cand,
      input commit_valid,
      input commit_bitmap
  );
  modport weight(output voq_key);
  modport admission(output fenced);
  modport xbar(input src_valid, input src);
endinterface
