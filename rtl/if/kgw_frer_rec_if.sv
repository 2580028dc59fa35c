// FRER recovery request from one receive context

interface kgw_frer_rec_if;
  import kgw_pkg::*;

  logic req_valid;
  logic req_ready;
  stream_t req_stream;
  logic req_tagged;
  logic [SEQ_W-1:0] req_sequence;
  logic resp_valid;
  frer_verdict_e resp_verdict;

  modport context_side(
      output req_valid,
      output req_stream,
      output req_tagged,
      output req_sequence,
      input req_ready,
      input resp_valid,
      input resp_verdict
  );

  modport recovery(
      input req_valid,
      input req_stream,
      input req_tagged,
      input req_sequence,
      output req_ready,
      output resp_valid,
      output resp_verdict
  );
endinterface
