// Receive path environment

localparam bit [15:0] WINDOW_ETH_INGRESS[PORTS] = '{16'h8000, 16'h9000};
localparam bit [15:0] WINDOW_UNPACKER = 16'hA000;
localparam int TABLE_STREAM_ID[PORTS] = '{9, 10};
localparam int TABLE_STREAM_FILTER[PORTS] = '{11, 12};
localparam int TABLE_METER[PORTS] = '{13, 14};
localparam int TABLE_RX_MAP = 15;
localparam int BUFFER_ALPHA_SHIFT = 'h004;
localparam int UNPACKER_CONTAINERS = 'h001;
localparam int UNPACKER_DISCARDED = 'h002;
localparam int UNPACKER_COPIES = 'h003;
localparam int UNPACKER_NO_BUFFER = 'h004;
localparam int EGRESS_CONTROL = 'h000;
localparam int EGRESS_LATE_COUNT = 'h001;
localparam int EGRESS_BACKLOG_CAP_0 = 'h008;
localparam int EGRESS_CHANNEL_STATUS_0 = 'h010;

kgw_rx_pkg::rx_model rx;
bit               rx_active;
byte unsigned     rx_bytes[PORTS][2][$];
bit               rx_user[PORTS][2];
bit               rx_synced[PORTS][2];
longint           rx_linear;
longint           rx_monotonic;
bit               rx_time_started;
int               rx_discarded[PORTS][2];
longint           rx_first_ns[PORTS][2];
int               rx_id_used[PORTS][int];

// Time, Ethernet receive pins and CAN transmit pins into the receive model
always @(posedge clk) begin
  kgw_rx_pkg::rx_can_pins_t pins[CHANNELS];
  if (rst_n !== 1'b1) begin
    rx_time_started = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      for (int lane = 0; lane < 2; lane++) begin
        rx_synced[p][lane] = 1'b0;
        rx_bytes[p][lane].delete();
      end
    end
    if (rx != null) rx.operational = 1'b0;
  end else begin
    if (!rx_time_started) begin
      rx_linear = longint'(time_ns);
      rx_monotonic = longint'(time_ns);
      rx_time_started = 1'b1;
    end else begin
      rx_linear += longint'($signed(32'(time_ns - rx_linear[31:0])));
      rx_monotonic += 3;
    end
    if (rx != null && rx_active) begin
      if (eth_rx_express_tready[0] === 1'b1) rx.operational = 1'b1;
      for (int p = 0; p < PORTS; p++) begin
        for (int lane = 0; lane < 2; lane++) rx_lane(p, lane);
      end
      for (int c = 0; c < CHANNELS; c++) begin
        pins[c].valid = (can_tx_valid[c] === 1'b1);
        pins[c].ready = (can_tx_ready[c] === 1'b1);
        pins[c].first = (can_tx_first[c] === 1'b1);
        pins[c].last = (can_tx_last[c] === 1'b1);
        pins[c].data = can_tx_data[c];
        pins[c].id = can_tx_id[c];
        pins[c].ide = can_tx_ide[c];
        pins[c].fdf = can_tx_fdf[c];
        pins[c].brs = can_tx_brs[c];
        pins[c].esi = can_tx_esi[c];
        pins[c].dlc = can_tx_dlc[c];
        pins[c].tag = can_tx_tag[c];
        pins[c].status_valid = (can_tx_status_valid[c] === 1'b1);
        pins[c].status_tag = can_tx_status_tag[c];
        pins[c].status_done = (can_tx_status_done[c] === 1'b1);
        pins[c].abort_request = (can_tx_abort_request[c] === 1'b1);
      end

      // Take CAN egress enables from the PREADY of a CONTROL write
      if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1 && apb_pwrite === 1'b1 &&
          apb_pslverr !== 1'b1 && apb_paddr == WINDOW_CAN_EGRESS + 16'(EGRESS_CONTROL * 4)) begin
        rx.control_written(apb_pwdata[CHANNELS-1:0]);
      end
      rx.clock_edge(time_ns, rx_linear, pins);
    end
  end
end

// Collect the beats of one receive interface. After a reset, everything up to the first tlast is discarded.
function automatic void rx_lane(int p, int lane);
  logic valid = lane ? eth_rx_preempt_tvalid[p] : eth_rx_express_tvalid[p];
  logic ready = lane ? eth_rx_preempt_tready[p] : eth_rx_express_tready[p];
  logic [31:0] data = lane ? eth_rx_preempt_tdata[p] : eth_rx_express_tdata[p];
  logic [3:0] keep = lane ? eth_rx_preempt_tkeep[p] : eth_rx_express_tkeep[p];
  logic last = lane ? eth_rx_preempt_tlast[p] : eth_rx_express_tlast[p];
  logic user = lane ? eth_rx_preempt_tuser[p] : eth_rx_express_tuser[p];
  kgw_rx_pkg::rx_received frame;
  if (valid !== 1'b1 || ready !== 1'b1) return;
  if (rx_bytes[p][lane].size() == 0) rx_first_ns[p][lane] = rx_linear;
  for (int j = 0; j < 4; j++) if (last !== 1'b1 || keep[j] === 1'b1) rx_bytes[p][lane].push_back(data[8*j+:8]);
  if (last !== 1'b1) return;
  if (!rx_synced[p][lane]) begin
    rx_synced[p][lane] = 1'b1;
    rx_discarded[p][lane]++;
    $display("tb: port %0d %s receive resynchronized, %0d bytes discarded", p, lane ? "preemptable" : "express",
             rx_bytes[p][lane].size());
    rx_bytes[p][lane].delete();
    return;
  end
  frame = new();
  frame.port = p;
  frame.lane = lane;
  frame.data = rx_bytes[p][lane];
  frame.mac_error = (user === 1'b1);
  frame.first_ns = rx_first_ns[p][lane];
  frame.end_ns = rx_linear;
  frame.end_clock = time_track.clock;
  frame.monotonic_ns = rx_monotonic;
  rx_bytes[p][lane].delete();
  rx.receive(frame);
endfunction

// Start the receive model after reset and init
task automatic rx_start();
  if (rx == null) rx = new();
  rx.reset();
  void'($value$plusargs("rx_verbose=%d", rx.verbose));
  rx_active = 1'b1;
  foreach (rx_id_used[p]) rx_id_used[p].delete();
  if (eth_rx_express_tready[0] === 1'b1) rx.operational = 1'b1;
endtask

// Stream addressing used by the receive tests
function automatic bit [47:0] rx_destination(int stream);
  return 48'h02_4B_47_00_20_00 | 48'(stream);
endfunction

function automatic bit [11:0] rx_vid(int stream);
  return 12'(300 + stream);
endfunction

// Identification entry in the first free way of a port
task automatic rx_identify(int port, bit [47:0] destination, bit [11:0] vid, int stream);
  bit [63:0] key = stream_key(destination, vid);
  for (int way = 0; way < 4; way++) begin
    int index = way * 128 + way_slot(key, way, 7);
    bit [127:0] entry = '0;
    if (rx_id_used[port].exists(index)) continue;
    rx_id_used[port][index] = 1;
    entry[11:0] = vid;
    entry[59:12] = destination;
    entry[63] = 1'b1;
    entry[71:64] = 8'(stream);
    table_write(TABLE_STREAM_ID[port], index, entry);
    rx.identify(port, destination, vid, stream);
    return;
  end
  error($sformatf("no free identification way for stream %0d on port %0d", stream, port));
endtask

function automatic kgw_rx_pkg::rx_filter rx_open_filter();
  kgw_rx_pkg::rx_filter entry = new();
  entry.enable = 1'b1;
  entry.container = 1'b1;
  entry.max_sdu = 1536;
  return entry;
endfunction

task automatic rx_set_filter(int port, int stream, kgw_rx_pkg::rx_filter entry);
  table_write(TABLE_STREAM_FILTER[port], stream, entry.entry());
  rx.set_filter(port, stream, entry);
endtask

task automatic rx_set_meter(int port, int index, kgw_rx_pkg::rx_meter entry);
  table_write(TABLE_METER[port], index, entry.entry());
  rx.set_meter(port, index, entry, 32'(rx_monotonic));
endtask

task automatic rx_set_frer(int stream, bit enable, int length, longint timeout);
  bit [127:0] entry = '0;
  entry[0] = enable;
  entry[13:8] = 6'(length);
  entry[52:32] = 21'(timeout);
  table_write(TABLE_FRER_STREAM, stream, entry);
  rx.set_frer(stream, enable, length, timeout);
endtask

task automatic rx_set_map(int stream, bit [5:0] mask, bit [31:0] latency_ns, bit enable = 1'b1);
  kgw_rx_pkg::rx_map_entry entry = new();
  entry.channel_mask = mask;
  entry.enable = enable;
  entry.latency_ns = latency_ns;
  table_write(TABLE_RX_MAP, stream, entry.entry());
  rx.set_map(stream, mask, enable, latency_ns);
endtask

// A container stream received on both ports with recovery
task automatic rx_stream(int stream, bit [5:0] mask, bit [31:0] latency_ns, int history = 8, longint timeout = 0,
                         bit frer_enable = 1'b1);
  for (int p = 0; p < PORTS; p++) begin
    rx_identify(p, rx_destination(stream), rx_vid(stream), stream);
    rx_set_filter(p, stream, rx_open_filter());
  end
  rx_set_frer(stream, frer_enable, history, timeout);
  rx_set_map(stream, mask, latency_ns);
endtask

// Fast CAN buses, so that frames leave the controllers quickly
task automatic rx_start_buses(real nominal_bps = 1.0e6, real data_bps = 8.0e6);
  for (int c = 0; c < CHANNELS; c++) begin
    u_can.bus[c].set_rates(nominal_bps, data_bps);
    u_can.bus[c].start();
  end
endtask

// One CAN record with random payload. The channel field is the source channel.
function automatic ref_frame rx_record(int source_channel, bit [28:0] id, bit ide, bit fdf, bit [3:0] dlc);
  ref_frame frame = new();
  frame.channel = source_channel;
  frame.id = ide ? id : {18'b0, id[10:0]};
  frame.ide = ide;
  frame.fdf = fdf;
  frame.brs = fdf && $urandom_range(0, 1);
  frame.esi = fdf && ($urandom_range(0, 3) == 0);
  frame.dlc = dlc;
  frame.timestamp = $urandom;
  for (int k = 0; k < frame.data_length(); k++) frame.data.push_back(byte'($urandom));
  return frame;
endfunction

function automatic ref_frame rx_random_record(bit [28:0] ids[$]);
  bit fdf = $urandom_range(0, 1);
  bit [28:0] id = ids[$urandom_range(0, ids.size() - 1)];
  return rx_record($urandom_range(0, 5), id, id > 29'h7FF, fdf, 4'($urandom_range(0, fdf ? 15 : 8)));
endfunction

function automatic ref_container rx_container(int stream, bit [15:0] sequence_number, longint container_time,
                                              ref_frame records[$]);
  ref_container container = new();
  container.destination = rx_destination(stream);
  container.source = 48'h02_00_00_00_01_00;
  container.vid = rx_vid(stream);
  container.pcp = 3'd6;
  container.sequence_number = sequence_number;
  container.stream = stream;
  container.container_time = container_time;
  container.records = records;
  container.build();
  return container;
endfunction

// Drive a frame into a port at line rate, after the frames already queued on that interface
task automatic rx_send(int port, byte unsigned data[$], bit express = 1'b1, bit bad = 1'b0);
  void'(u_eth.port[port].drive_bytes(data, express, bad));
endtask

// Wait until every modelled frame has left CAN egress
task automatic rx_drain(longint limit_ns);
  longint deadline = rx_linear + limit_ns;
  while (rx_linear < deadline) begin
    bit idle = (rx.held() == 0);
    for (int c = 0; c < CHANNELS; c++) if (rx.state[c] != kgw_rx_pkg::HANDOVER_IDLE) idle = 1'b0;
    if (idle) return;
    repeat (50) @(posedge clk);
  end
  error($sformatf("%0d frames still held by CAN egress after %0d ns", rx.held(), limit_ns));
  for (int c = 0; c < CHANNELS; c++) begin
    foreach (rx.queue[c][i]) $display("tb: still queued: %s eligible %0d", rx.queue[c][i].describe(), rx.queue[c][i].eligible);
    foreach (rx.backlog[c][i]) $display("tb: still in the backlog: %s eligible %0d", rx.backlog[c][i].describe(),
                                        rx.backlog[c][i].eligible);
  end
endtask

// Counters of the receive path against the model
task automatic rx_compare(int set, int index, int id, ref int compared);
  bit [31:0] value;
  longint want = rx.counters.get(set, index, id);
  read_counter(set, index, id, value);
  compared++;
  if (longint'(value) != want) begin
    error($sformatf("counter set %0d index %0d id %0d is %0d, model %0d", set, index, id, value, want));
  end
endtask

task automatic rx_check_counters(int streams[$]);
  int compared = 0;
  int stream_ids[$] = '{32, 34, 35, 36, 37, 38, 39, 40, 41, 4, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 22};
  int channel_ids[$] = '{33, 42, 43, 44, 4, 7};
  int port_ids[$] = '{32, 4, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 20, 22};
  bit [31:0] value;
  rx.settle_timeouts(rx_monotonic);
  foreach (streams[i]) foreach (stream_ids[k]) rx_compare(kgw_rx_pkg::SET_STREAM, streams[i], stream_ids[k], compared);
  for (int c = 0; c < CHANNELS; c++) foreach (channel_ids[k]) rx_compare(kgw_rx_pkg::SET_CHANNEL, c, channel_ids[k], compared);
  for (int p = 0; p < PORTS; p++) foreach (port_ids[k]) rx_compare(kgw_rx_pkg::SET_PORT, p, port_ids[k], compared);

  reg_read(WINDOW_UNPACKER, UNPACKER_CONTAINERS, value);
  if (longint'(value) != rx.containers_passed) error($sformatf("unpacker CONTAINERS is %0d, model %0d", value, rx.containers_passed));
  reg_read(WINDOW_UNPACKER, UNPACKER_DISCARDED, value);
  if (longint'(value) != rx.containers_discarded) error($sformatf("unpacker DISCARDED is %0d, model %0d", value, rx.containers_discarded));
  reg_read(WINDOW_UNPACKER, UNPACKER_COPIES, value);
  if (longint'(value) != rx.copies_queued) error($sformatf("unpacker COPIES is %0d, model %0d", value, rx.copies_queued));
  reg_read(WINDOW_UNPACKER, UNPACKER_NO_BUFFER, value);
  if (longint'(value) != rx.copies_refused) error($sformatf("unpacker NO_BUFFER is %0d, model %0d", value, rx.copies_refused));
  reg_read(WINDOW_CAN_EGRESS, EGRESS_LATE_COUNT, value);
  if (longint'(value) != rx.late_count) error($sformatf("CAN egress LATE_COUNT is %0d, model %0d", value, rx.late_count));
  $display("tb: %0d receive path counters and 5 registers compared with the model", compared);
endtask

// Every cell back in the free list once the receive path is idle
task automatic rx_check_cells();
  bit [31:0] value;
  repeat (20) @(posedge clk);
  reg_read(WINDOW_BUFFER, BUFFER_FREE_CELLS, value);
  if (value[11:0] != 12'(rx.buffer.free_cells) || rx.buffer.free_cells != kgw_rx_pkg::NUM_CELLS) begin
    error($sformatf("FREE_CELLS is %0d, model %0d of %0d", value[11:0], rx.buffer.free_cells, kgw_rx_pkg::NUM_CELLS));
  end else begin
    $display("tb: all %0d cells are free", kgw_rx_pkg::NUM_CELLS);
  end
endtask

// Frames delivered to one channel, in the order the controller took them
function automatic int rx_delivered(int channel);
  return rx.delivered[channel].size();
endfunction

// Frames for the host against host_out, in order per port and context, with their ingress timestamps
function automatic void rx_check_host();
  kgw_rx_pkg::rx_received wanted[PORTS][2][$];
  int next_index[PORTS][2];
  int matched = 0;
  foreach (rx.to_host[i]) wanted[rx.to_host[i].port][rx.to_host[i].lane].push_back(rx.to_host[i]);
  foreach (host.received[m]) begin
    byte unsigned got[$] = host.received[m].data;
    byte unsigned want[$];
    kgw_ref_host_pkg::ref_host_received expected;
    kgw_rx_pkg::rx_received frame;
    kgw_ref_host_pkg::ptp_time stamp;
    int p;
    int lane;
    if (got.size() < 4 || got[0][3:0] != 4'(kgw_ref_host_pkg::HOST_TYPE_RECEIVED)) begin
      error($sformatf("host_out message %0d of %0d bytes is not a received frame", m, got.size()));
      continue;
    end
    p = int'(got[0][4]);
    lane = int'(got[0][5]);
    if (next_index[p][lane] >= wanted[p][lane].size()) begin
      error($sformatf("host_out message %0d: unexpected frame of port %0d context %0d, %0d bytes", m, p, lane,
                      got.size()));
      continue;
    end
    frame = wanted[p][lane][next_index[p][lane]++];

    // Build the expected message as bytes in lane order
    stamp = new(frame.first_ns);
    expected = new();
    expected.port = p;
    expected.preemptable = lane[0];
    expected.data = frame.data;
    expected.stamp = stamp;
    begin
      kgw_ref_host_pkg::host_message_words words = expected.message();
      for (int w = 0; w < 4; w++) for (int j = 0; j < 4; j++) want.push_back(words.words[w][8*j+:8]);
      foreach (frame.data[k]) want.push_back(frame.data[k]);
    end
    if (!rx_same_host_bytes(want, got)) begin
      error($sformatf("host_out frame %0d of port %0d context %0d differs from the model: %0d bytes, header 0x%02h%02h%02h%02h, stamp %0d ns, expected %0d bytes, stamp %0d ns",
                      next_index[p][lane] - 1, p, lane, got.size(), got[3], got[2], got[1], got[0],
                      (got.size() >= 8) ? {got[7], got[6], got[5], got[4]} : 0, want.size(), stamp.nanos));
    end else begin
      matched++;
    end
  end
  for (int p = 0; p < PORTS; p++) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (next_index[p][lane] != wanted[p][lane].size()) begin
        error($sformatf("port %0d context %0d: %0d frames for the host, %0d on host_out", p, lane,
                        wanted[p][lane].size(), next_index[p][lane]));
      end
    end
  end
  $display("tb: %0d frames for the host expected, %0d matched on host_out", rx.to_host.size(), matched);
endfunction

function automatic bit rx_same_host_bytes(byte unsigned a[$], byte unsigned b[$]);
  if (a.size() != b.size()) return 1'b0;
  foreach (a[i]) if (a[i] != b[i]) return 1'b0;
  return 1'b1;
endfunction

// Deterministic CAN egress over every frame delivered so far
task automatic rx_acceptance(string label);
  int frames;
  int at_launch;
  int pairs;
  int late_offers = rx.acceptance(label, frames, at_launch, pairs);
  if (late_offers != 0) error($sformatf("%s: %0d of %0d frames reached the controller after their bound", label, late_offers, frames));
  if (frames == 0) error($sformatf("%s: no frame reached a controller", label));
endtask

// Fold the model's findings into the test result
task automatic rx_finish();
  rx_check_host();
  $display("tb: receive model: %0d containers passed, %0d discarded, %0d copies, %0d late, %0d offers timed exactly",
           rx.containers_passed, rx.containers_discarded, rx.copies_queued, rx.late_count, rx.offers_timed);
  $display("tb: receive model: FRER %0d passed, %0d discarded, %0d rogue; %0d model errors, %0d open outcomes",
           rx.frer_verdicts[0], rx.frer_verdicts[1], rx.frer_verdicts[2], rx.errors, rx.ambiguous);
  tb_errors += rx.errors + rx.ambiguous;
  rx_active = 1'b0;
endtask
