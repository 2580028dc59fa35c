// Stream identification and filter lookup

module kgw_eth_ingress_lookup
  import kgw_pkg::*;
  import kgw_eth_ingress_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                hold,
  output logic                                busy,

  // Init sweep
  input  logic                                sweep_valid,
  input  logic [STREAM_W-1:0]                 sweep_index,

  // Context requests
  input  logic [NUM_CONTEXTS-1:0]             request_valid,
  output logic [NUM_CONTEXTS-1:0]             request_ready,
  input  logic [NUM_CONTEXTS-1:0][63:0]       request_key,
  output logic [NUM_CONTEXTS-1:0]             response_valid,
  output lookup_t                             response,

  // Table access, identification or filter
  input  logic                                table_valid,
  output logic                                table_ready,
  input  logic                                table_filter,
  input  logic                                table_write,
  input  logic [8:0]                          table_index,
  input  logic [TABLE_DATA_W-1:0]             table_data,
  output logic                                table_resp_valid,
  output logic [TABLE_DATA_W-1:0]             table_resp_data,

  // Sticky gate state kept by the verdict
  input  logic [NUM_STREAMS-1:0]              sticky_closed,
  output logic                                sticky_write,
  output stream_t                             sticky_stream,
  output logic                                sticky_value
);

  logic grant_table;
  logic grant_lookup;
  logic grant_context;
  logic last_context;
  logic [KEY_W-1:0] key;
  // Only the slot bits of each hash are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CONTEXTS-1:0][31:0] context_crc32;
  logic [NUM_CONTEXTS-1:0][31:0] context_crc32c;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_CONTEXTS-1:0][NUM_WAYS-1:0][WAY_SLOT_W-1:0] context_slot_q;
  logic [NUM_WAYS-1:0][WAY_SLOT_W-1:0] way_slot;

  logic [NUM_WAYS-1:0] id_enable;
  logic [NUM_WAYS-1:0] id_write;
  logic [NUM_WAYS-1:0][WAY_SLOT_W-1:0] id_address;
  logic [ID_WORD_W-1:0] id_wdata;
  logic [NUM_WAYS-1:0][ID_WORD_W-1:0] id_rdata;

  logic filter_enable;
  logic filter_write;
  stream_t filter_address;
  filter_t filter_wdata;
  filter_t filter_rdata;

  logic stage1_lookup;
  logic stage1_context;
  logic [KEY_W-1:0] stage1_key;
  logic stage1_table;
  logic stage1_filter;
  logic stage1_read;
  logic [1:0] stage1_way;
  stream_t stage1_index;
  logic stage2_lookup;
  logic stage2_context;
  logic stage2_hit;
  stream_t stage2_stream;
  logic stage3_lookup;
  logic stage3_context;
  logic stage3_hit;
  stream_t stage3_stream;

  logic hit;
  stream_t hit_stream;
  filter_t written_filter;

  // Grant table accesses first, unless a lookup needs the filter RAM
  assign grant_table = table_valid && !sweep_valid && !stage2_lookup;
  assign grant_lookup = !sweep_valid && !grant_table && !hold && request_valid != '0;
  assign grant_context = (request_valid == 2'b11) ? !last_context : request_valid[1];
  assign table_ready = grant_table;

  always_comb begin
    request_ready = '0;
    request_ready[grant_context] = grant_lookup;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_context <= 1'b0;
    end else if (grant_lookup) begin
      last_context <= grant_context;
    end
  end

  assign key = request_key[grant_context][KEY_W-1:0];

  // Hash both contexts' keys and pick the slots after the grant, so that the grant does not
  // wait in front of the hash on its way to the RAM addresses
  // The slots are registered, and a context offers its key no earlier than one clock after
  // loading it.
  always_comb begin
    for (int index = 0; index < NUM_CONTEXTS; index++) begin
      context_crc32[index] = hash_crc32(request_key[index]);
      context_crc32c[index] = hash_crc32c(request_key[index]);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_CONTEXTS; index++) begin
      context_slot_q[index][0] <= context_crc32[index][WAY_SLOT_W-1:0];
      context_slot_q[index][1] <= context_crc32[index][12+:WAY_SLOT_W];
      context_slot_q[index][2] <= context_crc32c[index][WAY_SLOT_W-1:0];
      context_slot_q[index][3] <= context_crc32c[index][12+:WAY_SLOT_W];
    end
  end

  assign way_slot = context_slot_q[grant_context];

  // Identification RAMs, one per way
  assign written_filter = '{
    meter: table_data[FILTER_METER_LSB+:8],
    meter_enable: table_data[FILTER_METER_ENABLE_BIT],
    sticky_enable: table_data[FILTER_STICKY_ENABLE_BIT],
    gate_tc: table_data[FILTER_GATE_TC_LSB+:TC_W],
    gate_mode: table_data[FILTER_GATE_MODE_LSB+:2],
    max_sdu: table_data[FILTER_SDU_LSB+:SDU_W],
    container: table_data[FILTER_CONTAINER_BIT],
    enable: table_data[FILTER_ENABLE_BIT]
  };

  always_comb begin
    id_enable = '0;
    id_write = '0;
    id_address = way_slot;
    id_wdata = {table_data[ID_VALID_BIT], table_data[ID_STREAM_LSB+:STREAM_W], table_data[KEY_W-1:0]};
    if (sweep_valid) begin
      id_enable = '1;
      id_write = '1;
      id_wdata = '0;
      for (int way = 0; way < NUM_WAYS; way++) begin
        id_address[way] = sweep_index[WAY_SLOT_W-1:0];
      end
    end else if (grant_table && !table_filter) begin
      id_enable[table_index[8:7]] = 1'b1;
      id_write[table_index[8:7]] = table_write;
      id_address[table_index[8:7]] = table_index[6:0];
    end else if (grant_lookup) begin
      id_enable = '1;
    end
  end

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    kgw_ram_sp #(
      .DEPTH(WAY_SLOTS),
      .WIDTH(ID_WORD_W)
    ) u_ways (
      .clk(clk),
      .en(id_enable[way]),
      .we(id_write[way]),
      .addr(id_address[way]),
      .wdata(id_wdata),
      .rdata(id_rdata[way])
    );
  end

  // Filter RAM
  always_comb begin
    filter_enable = 1'b0;
    filter_write = 1'b0;
    filter_address = stage2_stream;
    filter_wdata = written_filter;
    if (sweep_valid) begin
      filter_enable = 1'b1;
      filter_write = 1'b1;
      filter_address = sweep_index;
      filter_wdata = '0;
    end else if (grant_table && table_filter) begin
      filter_enable = 1'b1;
      filter_write = table_write;
      filter_address = table_index[STREAM_W-1:0];
    end else if (stage2_lookup) begin
      filter_enable = 1'b1;
    end
  end

  kgw_ram_sp #(
    .DEPTH(NUM_STREAMS),
    .WIDTH(FILTER_W)
  ) u_filters (
    .clk(clk),
    .en(filter_enable),
    .we(filter_write),
    .addr(filter_address),
    .wdata(filter_wdata),
    .rdata(filter_rdata)
  );

  // A filter write also sets the sticky gate state
  assign sticky_write = grant_table && table_filter && table_write;
  assign sticky_stream = table_index[STREAM_W-1:0];
  assign sticky_value = table_data[FILTER_STICKY_CLOSED_BIT];

  // Compare the four ways and take the lowest hit
  always_comb begin
    hit = 1'b0;
    hit_stream = '0;
    for (int way = NUM_WAYS - 1; way >= 0; way--) begin
      if (id_rdata[way][ID_WORD_W-1] && id_rdata[way][KEY_W-1:0] == stage1_key) begin
        hit = 1'b1;
        hit_stream = id_rdata[way][KEY_W+:STREAM_W];
      end
    end
  end

  // Pipeline stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_lookup <= 1'b0;
      stage1_table <= 1'b0;
      stage2_lookup <= 1'b0;
      stage3_lookup <= 1'b0;
      table_resp_valid <= 1'b0;
    end else begin
      stage1_lookup <= grant_lookup;
      stage1_table <= grant_table;
      stage2_lookup <= stage1_lookup;
      stage3_lookup <= stage2_lookup;
      table_resp_valid <= stage1_table && stage1_read;
    end
  end

  always_ff @(posedge clk) begin
    stage1_context <= grant_context;
    stage1_key <= key;
    stage1_filter <= table_filter;
    stage1_read <= !table_write;
    stage1_way <= table_index[8:7];
    stage1_index <= table_index[STREAM_W-1:0];
    stage2_context <= stage1_context;
    stage2_hit <= hit;
    stage2_stream <= hit_stream;
    stage3_context <= stage2_context;
    stage3_hit <= stage2_hit;
    stage3_stream <= stage2_stream;
  end

  // Return table read data in the entry layout
  always_ff @(posedge clk) begin
    table_resp_data <= '0;
    if (stage1_read && stage1_filter) begin
      table_resp_data[FILTER_ENABLE_BIT] <= filter_rdata.enable;
      table_resp_data[FILTER_CONTAINER_BIT] <= filter_rdata.container;
      table_resp_data[FILTER_SDU_LSB+:SDU_W] <= filter_rdata.max_sdu;
      table_resp_data[FILTER_GATE_MODE_LSB+:2] <= filter_rdata.gate_mode;
      table_resp_data[FILTER_GATE_TC_LSB+:TC_W] <= filter_rdata.gate_tc;
      table_resp_data[FILTER_STICKY_ENABLE_BIT] <= filter_rdata.sticky_enable;
      table_resp_data[FILTER_STICKY_CLOSED_BIT] <= sticky_closed[stage1_index];
      table_resp_data[FILTER_METER_ENABLE_BIT] <= filter_rdata.meter_enable;
      table_resp_data[FILTER_METER_LSB+:8] <= filter_rdata.meter;
    end else if (stage1_read) begin
      table_resp_data[KEY_W-1:0] <= id_rdata[stage1_way][KEY_W-1:0];
      table_resp_data[ID_VALID_BIT] <= id_rdata[stage1_way][ID_WORD_W-1];
      table_resp_data[ID_STREAM_LSB+:STREAM_W] <= id_rdata[stage1_way][KEY_W+:STREAM_W];
    end
  end

  // Answer the context
  always_comb begin
    response_valid = '0;
    response_valid[stage3_context] = stage3_lookup;
    response = '{hit: stage3_hit, stream: stage3_stream, filter: filter_rdata};
  end

  assign busy = stage1_lookup || stage2_lookup || stage3_lookup;

endmodule
