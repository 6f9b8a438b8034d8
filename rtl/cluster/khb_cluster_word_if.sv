interface khb_cluster_word_if;

  import khb_pkg::*;

  logic valid;
  logic ready;
  logic [WORD_W-1:0] data;
  // the buffered word failed its parity check
  logic error;
  // the sender's ready fell, and every buffered word was dropped
  logic flush;

  modport source(output valid, output data, output error, output flush, input ready);
  modport sink(input valid, input data, input error, input flush, output ready);
  modport monitor(input valid, input data, input error, input flush, input ready);

endinterface
