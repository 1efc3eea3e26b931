interface mv_slot_if;
  import mv_pkg::*;

  logic slot_start;
  phase_t phase;
  slot_count_t slot_count;

  modport timer(output slot_start, output phase, output slot_count);
  modport unit(input slot_start, input phase, input slot_count);
endinterface
