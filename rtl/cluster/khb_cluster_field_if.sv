interface khb_cluster_field_if;

  import khb_pkg::*;
  import khb_cluster_pkg::*;

  logic valid;
  logic ready;
  // data is one whole word (header, summary or a word in bypass), sent as it is
  logic whole;
  // a field in data[FIELD_MAX_W-1:0], bit 0 first, and its length in bits
  logic [WORD_W-1:0] data;
  logic [FIELD_LENGTH_W-1:0] length;
  // the last field of its event, after which the payload word is padded and ended
  logic last;

  modport source(output valid, output whole, output data, output length, output last, input ready);
  modport sink(input valid, input whole, input data, input length, input last, output ready);
  modport monitor(input valid, input whole, input data, input length, input last, input ready);

endinterface
