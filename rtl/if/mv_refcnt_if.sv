interface mv_refcnt_if;
  import mv_pkg::*;

  // count initialisation at enqueue
  logic init_valid;
  ptr_t init_ptr;
  refcount_t init_count;

  // release of a buffer that never entered a list
  logic release_valid;
  ptr_t release_ptr;

  // service decrement at dequeue
  logic dec_valid;
  ptr_t dec_ptr;
  refcount_t dec_count;

  // flush walk decrement, one copy
  logic flush_valid;
  ptr_t flush_ptr;

  modport replicator(
      output init_valid,
      output init_ptr,
      output init_count,
      output release_valid,
      output release_ptr
  );
  modport voq(output dec_valid, output dec_ptr, output dec_count, output flush_valid, output flush_ptr);
  modport admission(
      input init_valid,
      input init_ptr,
      input init_count,
      input release_valid,
      input release_ptr,
      input dec_valid,
      input dec_ptr,
      input dec_count,
      input flush_valid,
      input flush_ptr
  );
endinterface
