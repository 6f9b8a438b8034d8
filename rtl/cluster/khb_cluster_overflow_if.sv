interface khb_cluster_overflow_if;

  import khb_cluster_pkg::*;

  logic valid;
  logic ready;
  // the event's overflow ends here, and the item carries no record
  logic close;
  cluster_record_t record;

  modport parser(output valid, output close, output record, input ready);
  modport emitter(input valid, input close, input record, output ready);
  modport monitor(input valid, input close, input record, input ready);

endinterface
