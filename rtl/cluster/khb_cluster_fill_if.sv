interface khb_cluster_fill_if;

  import khb_pkg::*;
  import khb_cluster_pkg::*;

  logic valid;
  logic ready;
  fill_op_e op;
  // header or summary word of FILL_HEADER and FILL_SUMMARY
  logic [WORD_W-1:0] word;
  cluster_record_t record;
  // the request completes the context: hand it over after this summary, record or close
  logic last;
  // an error of the event known now (parity of the header, summary or record, or a cut)
  logic error;
  // records of this event past the context's capacity follow on the overflow port
  logic overflow;
  // a context is free or is freed at this edge, so a header taken now finds one
  logic header_ready;

  modport parser(
      output valid,
      output op,
      output word,
      output record,
      output last,
      output error,
      output overflow,
      input ready,
      input header_ready
  );
  modport finder(
      input valid,
      input op,
      input word,
      input record,
      input last,
      input error,
      input overflow,
      output ready,
      output header_ready
  );
  modport monitor(
      input valid,
      input op,
      input word,
      input record,
      input last,
      input error,
      input overflow,
      input ready,
      input header_ready
  );

endinterface
