// FRER sequence generation request

interface kgw_frer_gen_if;
  import kgw_pkg::*;

  logic req_valid;
  logic req_ready;
  stream_t req_stream;
  logic resp_valid;
  logic [SEQ_W-1:0] resp_sequence;

  modport requester(
      output req_valid,
      output req_stream,
      input req_ready,
      input resp_valid,
      input resp_sequence
  );

  modport generator(
      input req_valid,
      input req_stream,
      output req_ready,
      output resp_valid,
      output resp_sequence
  );
endinterface
