// Khondalite-GW reference model

package kgw_ref_pkg;
  timeunit 1ns; timeprecision 1ps;

  localparam int NUM_CAN = 6;
  localparam int NUM_PORTS = 2;
  localparam int NUM_STREAMS = 256;
  localparam int NUM_MASKED = 64;
  localparam int NUM_POLICERS = 64;
  localparam int EXACT_SLOTS = 512;

  localparam int MAX_RECORDS = 123;
  localparam int MAX_RECORD_BYTES = 1476;
  localparam int CONTAINER_HEADER_BYTES = 40;
  localparam int MIN_FRAME_BYTES = 60;
  localparam int WIRE_OVERHEAD_BYTES = 24;
  localparam int CONTAINER_VERSION = 1;

  localparam bit [15:0] TPID_VLAN = 16'h8100;
  localparam bit [15:0] ETHERTYPE_RTAG = 16'hF1C1;
  localparam bit [15:0] ETHERTYPE_CONTAINER = 16'h88B5;

  localparam bit [31:0] POLY_CRC32 = 32'h04C11DB7;
  localparam bit [31:0] POLY_CRC32C = 32'h1EDC6F41;

  typedef enum int {
    DROP_NONE = 0,
    DROP_NO_RULE = 1,
    DROP_MALFORMED = 2,
    DROP_POLICED = 3,
    DROP_NO_BUFFER = 4,
    DROP_CONGESTED = 5,
    DROP_EXPIRED = 6,
    DROP_TX_QUEUE_FULL = 7,
    DROP_MAC_ERROR = 8,
    DROP_LENGTH = 9,
    DROP_FILTERED = 10,
    DROP_GATE_CLOSED = 11,
    DROP_METER_RED = 12,
    DROP_FRER_DISCARD = 13,
    DROP_BAD_VERSION = 14,
    DROP_BAD_LENGTH = 15,
    DROP_BAD_COUNT = 16,
    DROP_BAD_DLC = 17,
    DROP_TRUNCATED = 18,
    DROP_OVERSIZE = 19,
    DROP_NO_HOST = 20,
    DROP_LATE = 21,
    DROP_LAUNCH_RANGE = 22,
    DROP_TIME_STEP = 23
  } drop_reason_e;

  typedef enum int {
    GATE_SET = 0,
    GATE_SET_AND_HOLD = 1,
    GATE_SET_AND_RELEASE = 2
  } gate_operation_e;

  typedef byte unsigned byte_queue_t[$];

  // Data length of a DLC
  function automatic int dlc_length(bit fdf, bit [3:0] dlc);
    int fd_lengths[16] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64};
    if (!fdf) return (dlc > 8) ? 8 : int'(dlc);
    return fd_lengths[dlc];
  endfunction

  // Hashes
  function automatic bit [31:0] crc_step(bit [31:0] crc, bit [63:0] key, bit [31:0] poly);
    for (int bit_index = 63; bit_index >= 0; bit_index--) begin
      bit feedback = crc[31] ^ key[bit_index];
      crc = {crc[30:0], 1'b0} ^ (feedback ? poly : 32'h0);
    end
    return crc;
  endfunction

  function automatic bit [63:0] can_key(int channel, bit ide, bit [28:0] id);
    bit [28:0] id_used = ide ? id : {18'b0, id[10:0]};
    return {31'b0, 3'(channel), ide, id_used};
  endfunction

  function automatic bit [63:0] stream_key(bit [47:0] destination, bit [11:0] vid);
    return {4'b0, destination, vid};
  endfunction

  // Slot of a key in one way, from bits 8:0 or 20:12 of CRC-32 or CRC-32C, narrowed for 128-entry ways
  function automatic int way_slot(bit [63:0] key, int way, int slot_bits);
    bit [31:0] crc = crc_step(32'hFFFF_FFFF, key, (way < 2) ? POLY_CRC32 : POLY_CRC32C);
    bit [31:0] field = (way % 2 == 0) ? crc : (crc >> 12);
    return int'(field & ((32'd1 << slot_bits) - 1));
  endfunction

  function automatic int can_exact_index(int way, int channel, bit ide, bit [28:0] id);
    return way * EXACT_SLOTS + way_slot(can_key(channel, ide, id), way, 9);
  endfunction

  function automatic void put16(ref byte_queue_t bytes, input bit [15:0] value);
    bytes.push_back(value[15:8]);
    bytes.push_back(value[7:0]);
  endfunction

  function automatic void put32(ref byte_queue_t bytes, input bit [31:0] value);
    put16(bytes, value[31:16]);
    put16(bytes, value[15:0]);
  endfunction

  function automatic void put48(ref byte_queue_t bytes, input bit [47:0] value);
    put16(bytes, value[47:32]);
    put32(bytes, value[31:0]);
  endfunction

  function automatic bit [31:0] get32(const ref byte_queue_t bytes, input int offset);
    return {bytes[offset], bytes[offset+1], bytes[offset+2], bytes[offset+3]};
  endfunction

  function automatic bit [15:0] get16(const ref byte_queue_t bytes, input int offset);
    return {bytes[offset], bytes[offset+1]};
  endfunction

  // One CAN frame as the model tracks it
  class ref_frame;
    int           channel;
    bit [28:0]    id;
    bit           ide;
    bit           fdf;
    bit           brs;
    bit           esi;
    bit [3:0]     dlc;
    byte unsigned data[$];
    bit [31:0]    timestamp;

    int           serial;
    longint       handover_ns;
    longint       handover_clock;
    longint       intake_ns;

    // Classification
    drop_reason_e drop;
    int           rule;
    int           stream;
    bit [5:0]     forward_mask;


    function int data_length();
      return dlc_length(fdf, dlc);
    endfunction

    function int record_length();
      return 12 + 4 * ((data_length() + 3) / 4);
    endfunction

    function void record_bytes(ref byte_queue_t bytes);
      int length = record_length();
      bytes.push_back(8'(length));
      bytes.push_back({3'(channel), ide, fdf, brs, esi, 1'b0});
      bytes.push_back({dlc, 4'b0});
      bytes.push_back(8'h00);
      put32(bytes, {3'b0, ide ? id : {18'b0, id[10:0]}});
      put32(bytes, timestamp);
      for (int k = 0; k < length - 12; k++) bytes.push_back((k < data.size()) ? data[k] : 8'h00);
    endfunction

    function string describe();
      return $sformatf("ch%0d #%0d id 0x%0h%s %s dlc %0d", channel, serial, id, ide ? "x" : "",
                       fdf ? "fd" : "classic", dlc);
    endfunction
  endclass

  // Action of a CAN rule
  class ref_action;
    bit       stream_valid;
    int       stream;
    bit [5:0] forward_mask;
    int       policer;
    bit       drop;
  endclass

  // Token bucket of one rule, in units of 1/65,536,000 byte
  localparam longint TOKENS_PER_BYTE = 65536000;

  class ref_bucket;
    longint tokens;
    longint last_ns;
    bit     started;
  endclass

  class ref_policer_profile;
    bit     unlimited = 1'b0;
    longint rate;
    longint burst;

    function bit [127:0] entry();
      bit [127:0] value = '0;
      value[23:0] = 24'(rate);
      value[47:32] = 16'(burst);
      value[63] = unlimited;
      return value;
    endfunction
  endclass

  // CAN ingress classification: exact table, masked rules, defaults, policers
  class ref_classifier;
    ref_action          exact[bit [63:0]];
    bit                 masked_valid[NUM_MASKED];
    bit [32:0]          masked_value[NUM_MASKED];
    bit [32:0]          masked_mask[NUM_MASKED];
    ref_action          masked_action[NUM_MASKED];
    ref_action          default_action[NUM_CAN];
    ref_policer_profile profiles[NUM_POLICERS];
    ref_bucket          buckets[longint];

    function new();
      foreach (default_action[c]) begin
        default_action[c] = new();
        default_action[c].drop = 1'b1;
      end
      foreach (profiles[p]) profiles[p] = new();
      profiles[0].unlimited = 1'b1;
    endfunction

    // Masked rules match over {channel, ide, id}
    function bit [32:0] masked_key(int channel, bit ide, bit [28:0] id);
      return {3'(channel), ide, ide ? id : {18'b0, id[10:0]}};
    endfunction

    // Writing a rule fills its bucket to the cap of its profile
    function void fill(longint rule, ref_action action);
      ref_bucket bucket = new();
      int policer = (action.policer < 0) ? 0 : action.policer;
      bucket.tokens = profiles[policer].burst * TOKENS_PER_BYTE;
      bucket.started = 1'b0;
      buckets[rule] = bucket;
    endfunction

    function void add_exact(int channel, bit ide, bit [28:0] id, ref_action action);
      bit [63:0] key = can_key(channel, ide, id);
      exact[key] = action;
      fill(longint'(key), action);
    endfunction

    function void add_masked(int index, int channel, bit ide, bit [28:0] id, bit [32:0] mask, ref_action action);
      masked_valid[index] = 1'b1;
      masked_value[index] = masked_key(channel, ide, id);
      masked_mask[index] = mask;
      masked_action[index] = action;
      fill((longint'(1) << 40) + index, action);
    endfunction

    function void set_default(int channel, ref_action action);
      default_action[channel] = action;
      fill((longint'(2) << 40) + channel, action);
    endfunction

    // Action of a frame and the bucket of its rule
    function ref_action lookup(ref_frame frame, output longint rule);
      bit [63:0] key = can_key(frame.channel, frame.ide, frame.id);
      bit [32:0] masked = masked_key(frame.channel, frame.ide, frame.id);
      if (exact.exists(key)) begin
        rule = longint'(key);
        return exact[key];
      end
      for (int i = 0; i < NUM_MASKED; i++) begin
        if (masked_valid[i] && ((masked ^ masked_value[i]) & masked_mask[i]) == 0) begin
          rule = (longint'(1) << 40) + i;
          return masked_action[i];
        end
      end
      rule = (longint'(2) << 40) + frame.channel;
      return default_action[frame.channel];
    endfunction

    // Charge one record to the rule's bucket at the intake stamp
    function bit police(longint rule, int policer, int bytes, longint now_ns);
      ref_policer_profile profile = profiles[(policer < 0) ? 0 : policer];
      ref_bucket bucket;
      longint cap = profile.burst * TOKENS_PER_BYTE;
      longint cost = longint'(bytes) * TOKENS_PER_BYTE;
      if (profile.unlimited) return 1'b1;
      if (!buckets.exists(rule)) begin
        bucket = new();
        buckets[rule] = bucket;
      end
      bucket = buckets[rule];
      if (bucket.started && now_ns >= bucket.last_ns) begin
        bucket.tokens += profile.rate * (now_ns - bucket.last_ns);
      end
      if (bucket.tokens > cap) bucket.tokens = cap;
      if (!bucket.started || now_ns >= bucket.last_ns) bucket.last_ns = now_ns;
      bucket.started = 1'b1;
      if (bucket.tokens < cost) return 1'b0;
      bucket.tokens -= cost;
      return 1'b1;
    endfunction

    function void classify(ref_frame frame);
      longint rule;
      ref_action action = lookup(frame, rule);
      bit [5:0] forward;
      frame.rule = int'(rule);
      frame.stream = -1;
      frame.forward_mask = '0;
      forward = action.drop ? 6'b0 : action.forward_mask;
      forward[frame.channel] = 1'b0;
      if (action.drop || (!action.stream_valid && forward == 0)) begin
        frame.drop = DROP_NO_RULE;
        return;
      end
      if (!police(rule, action.policer, frame.record_length(), frame.intake_ns)) begin
        frame.drop = DROP_POLICED;
        frame.stream = action.stream_valid ? action.stream : -1;
        return;
      end
      frame.drop = DROP_NONE;
      frame.stream = action.stream_valid ? action.stream : -1;
      frame.forward_mask = forward;
    endfunction
  endclass

  // Packer stream entry
  class ref_stream;
    bit [47:0] destination;
    bit [11:0] vid;
    bit [2:0]  pcp;
    bit [1:0]  port_mask;
    bit [2:0]  tc;
    longint    max_age;
    longint    aging_threshold;

    function bit [127:0] entry();
      bit [127:0] value = '0;
      value[47:0] = destination;
      value[59:48] = vid;
      value[62:60] = pcp;
      value[65:64] = port_mask;
      value[70:68] = tc;
      value[99:72] = 28'(max_age);
      value[127:100] = 28'(aging_threshold);
      return value;
    endfunction
  endclass

  // Outcome of one slot
  class ref_selection;
    ref_frame taken[$];
    ref_frame expired[$];
    int       record_bytes;
  endclass

  // Container as built or as seen on a port
  class ref_container;
    int           port;
    bit [47:0]    destination;
    bit [47:0]    source;
    bit [11:0]    vid;
    bit [2:0]     pcp;
    bit [15:0]    sequence_number;
    int           stream;
    longint       container_time;
    int           record_count;
    int           record_bytes;
    ref_frame     records[$];
    byte unsigned bytes[$];

    function void build();
      bytes.delete();
      put48(bytes, destination);
      put48(bytes, source);
      put16(bytes, TPID_VLAN);
      put16(bytes, {pcp, 1'b0, vid});
      put16(bytes, ETHERTYPE_RTAG);
      put16(bytes, 16'h0000);
      put16(bytes, sequence_number);
      put16(bytes, ETHERTYPE_CONTAINER);
      bytes.push_back(8'(CONTAINER_VERSION));
      bytes.push_back(8'h00);
      bytes.push_back(8'(stream));
      bytes.push_back(8'(records.size()));
      record_bytes = 0;
      foreach (records[i]) record_bytes += records[i].record_length();
      record_count = records.size();
      put16(bytes, 16'(record_bytes));
      put16(bytes, 16'h0000);
      put32(bytes, container_time[63:32]);
      put32(bytes, container_time[31:0]);
      foreach (records[i]) records[i].record_bytes(bytes);
      while (bytes.size() < MIN_FRAME_BYTES) bytes.push_back(8'h00);
    endfunction

    // Header fields of a frame seen on a port, or 0 when it is no container
    function bit parse(const ref byte_queue_t data);
      if (data.size() < CONTAINER_HEADER_BYTES) return 1'b0;
      if (get16(data, 12) != TPID_VLAN || get16(data, 16) != ETHERTYPE_RTAG
          || get16(data, 22) != ETHERTYPE_CONTAINER) return 1'b0;
      bytes = data;
      destination = {get32(data, 0), get16(data, 4)};
      source = {get16(data, 6), get32(data, 8)};
      pcp = data[14][7:5];
      vid = get16(data, 14) & 16'h0FFF;
      sequence_number = get16(data, 20);
      stream = data[26];
      record_count = data[27];
      record_bytes = get16(data, 28);
      container_time = {get32(data, 32), get32(data, 36)};
      return 1'b1;
    endfunction

    // Records of a parsed container, as frames
    function bit parse_records(output string problem);
      int offset = CONTAINER_HEADER_BYTES;
      records.delete();
      problem = "";
      for (int i = 0; i < record_count; i++) begin
        ref_frame frame = new();
        int length;
        if (offset + 12 > bytes.size()) begin
          problem = $sformatf("record %0d starts past the frame end", i);
          return 1'b0;
        end
        length = bytes[offset];
        frame.channel = bytes[offset+1][7:5];
        frame.ide = bytes[offset+1][4];
        frame.fdf = bytes[offset+1][3];
        frame.brs = bytes[offset+1][2];
        frame.esi = bytes[offset+1][1];
        frame.dlc = bytes[offset+2][7:4];
        frame.id = 29'(get32(bytes, offset + 4));
        frame.timestamp = get32(bytes, offset + 8);
        if (length != frame.record_length() || offset + length > bytes.size()) begin
          problem = $sformatf("record %0d has length %0d for dlc %0d", i, length, frame.dlc);
          return 1'b0;
        end
        for (int k = 0; k < frame.data_length(); k++) frame.data.push_back(bytes[offset+12+k]);
        records.push_back(frame);
        offset += length;
      end
      return 1'b1;
    endfunction

    function int frame_length();
      int length = CONTAINER_HEADER_BYTES + record_bytes;
      return (length < MIN_FRAME_BYTES) ? MIN_FRAME_BYTES : length;
    endfunction
  endclass

  // Packer: queues per stream and channel, selection, container fields
  class ref_packer;
    ref_stream streams[NUM_STREAMS];
    int        quantum[NUM_CAN] = '{128, 128, 128, 128, 128, 128};
    int        deficit[NUM_STREAMS][NUM_CAN];
    int        pointer[NUM_STREAMS];
    ref_frame  queue[NUM_STREAMS * NUM_CAN][$];
    bit [47:0] source_mac[NUM_PORTS];

    function new();
      foreach (streams[s]) streams[s] = new();
    endfunction

    function void enqueue(ref_frame frame);
      queue[frame.stream * NUM_CAN + frame.channel].push_back(frame);
    endfunction

    function int queued(int stream);
      int total = 0;
      for (int c = 0; c < NUM_CAN; c++) total += queue[stream * NUM_CAN + c].size();
      return total;
    endfunction

    // Age of a record at the slot, 0 when negative
    function longint age(ref_frame frame, longint slot_ns);
      return (slot_ns > frame.intake_ns) ? slot_ns - frame.intake_ns : 0;
    endfunction

    // Selection of one slot over the first eligible[c] records of each queue
    function ref_selection select(int stream, longint slot_ns, int eligible[NUM_CAN]);
      ref_selection result = new();
      ref_stream entry = streams[stream];
      int left[NUM_CAN];
      bit blocked[NUM_CAN];
      int last_served = -1;
      int base = stream * NUM_CAN;

      left = eligible;
      foreach (blocked[c]) blocked[c] = 1'b0;
      for (int c = 0; c < NUM_CAN; c++) expire(result, stream, c, slot_ns, left);

      // Aging, oldest head first
      if (entry.aging_threshold != 0) begin
        forever begin
          int best = -1;
          longint best_age = -1;
          for (int c = 0; c < NUM_CAN; c++) begin
            longint head_age;
            if (blocked[c] || left[c] == 0) continue;
            head_age = age(queue[base + c][0], slot_ns);
            if (head_age > entry.aging_threshold && head_age > best_age) begin
              best = c;
              best_age = head_age;
            end
          end
          if (best < 0) break;
          if (!fits(result, queue[base + best][0])) begin
            blocked[best] = 1'b1;
          end else begin
            take(result, stream, best, slot_ns, left);
          end
        end
      end

      // Deficit round robin from the stored pointer
      forever begin
        bit any = 1'b0;
        for (int step = 0; step < NUM_CAN; step++) begin
          int c = (pointer[stream] + step) % NUM_CAN;
          if (blocked[c] || left[c] == 0) continue;
          any = 1'b1;
          if (!fits(result, queue[base + c][0])) begin
            blocked[c] = 1'b1;
            continue;
          end
          deficit[stream][c] += quantum[c];
          while (left[c] > 0) begin
            ref_frame head = queue[base + c][0];
            if (head.record_length() > deficit[stream][c]) break;
            if (!fits(result, head)) begin
              blocked[c] = 1'b1;
              break;
            end
            deficit[stream][c] -= head.record_length();
            take(result, stream, c, slot_ns, left);
            last_served = c;
          end
        end
        if (!any) break;
        // A pass that only blocked channels ends the phase on the next pass
      end

      // Carry-over
      for (int c = 0; c < NUM_CAN; c++) if (left[c] == 0) deficit[stream][c] = 0;
      if (last_served >= 0) pointer[stream] = (last_served + 1) % NUM_CAN;
      return result;
    endfunction

    function bit fits(ref_selection result, ref_frame frame);
      return result.taken.size() < MAX_RECORDS && result.record_bytes + frame.record_length() <= MAX_RECORD_BYTES;
    endfunction

    function void take(ref_selection result, int stream, int channel, longint slot_ns, ref int left[NUM_CAN]);
      ref_frame frame = queue[stream * NUM_CAN + channel].pop_front();
      left[channel]--;
      result.taken.push_back(frame);
      result.record_bytes += frame.record_length();
      expire(result, stream, channel, slot_ns, left);
    endfunction

    function void expire(ref_selection result, int stream, int channel, longint slot_ns, ref int left[NUM_CAN]);
      int index = stream * NUM_CAN + channel;
      if (streams[stream].max_age == 0) return;
      while (left[channel] > 0 && age(queue[index][0], slot_ns) > streams[stream].max_age) begin
        ref_frame frame = queue[index].pop_front();
        frame.drop = DROP_EXPIRED;
        left[channel]--;
        result.expired.push_back(frame);
      end
    endfunction

    // Container of a selection for one port
    function ref_container container(int stream, int port, bit [15:0] sequence_number, longint container_time,
                                     ref_selection selection);
      ref_container result = new();
      ref_stream entry = streams[stream];
      result.port = port;
      result.destination = entry.destination;
      result.source = source_mac[port];
      result.vid = entry.vid;
      result.pcp = entry.pcp;
      result.sequence_number = sequence_number;
      result.stream = stream;
      result.container_time = container_time;
      result.records = selection.taken;
      result.build();
      return result;
    endfunction
  endclass

  // CAN egress of locally forwarded frames, with one ID-ordered store per destination channel
  class ref_forward_entry;
    ref_frame frame;
    int       destination;
    bit [29:0] key;
    longint   arrival_ns;
    longint   queued_ns;
    longint   serial;
    bit       queued;
    bit       in_controller;
    bit       delivered;
  endclass

  // CAN egress for local forwards, with a 32-entry queue per channel and a backlog up to its limit behind it
  class ref_can_egress;
    localparam int QUEUE_ENTRIES = 32;

    ref_forward_entry held[NUM_CAN][$];
    int               backlog_cap[NUM_CAN] = '{96, 96, 96, 96, 96, 96};
    int               delivered[NUM_CAN];
    int               dropped[NUM_CAN];
    int               arrivals;

    // A frame reaches the queue at most this long after its handover or its refill. Later frames are not yet
    // known there.
    longint           arrival_max_ns = 3000;

    // Time of the latest status, which is when a backlog frame takes the freed entry
    longint           now_ns;

    // ID order key {base, IDE, extension}
    function bit [29:0] order_key(bit ide, bit [28:0] id);
      if (ide) return {id[28:18], 1'b1, id[17:0]};
      return {id[10:0], 1'b0, 18'b0};
    endfunction

    function int queued_count(int channel);
      int count = 0;
      foreach (held[channel][i]) if (held[channel][i].queued) count++;
      return count;
    endfunction

    // A local forward is due on arrival, so backlog frames enter the queue in arrival order
    function void refill(int channel);
      foreach (held[channel][i]) begin
        if (queued_count(channel) >= QUEUE_ENTRIES) return;
        if (!held[channel][i].queued) begin
          held[channel][i].queued = 1'b1;
          held[channel][i].queued_ns = now_ns;
        end
      end
    endfunction

    // Make one copy per destination of an accepted frame and return the channels whose copy is dropped
    function bit [5:0] forward(ref_frame frame);
      bit [5:0] drops = '0;
      for (int c = 0; c < NUM_CAN; c++) begin
        ref_forward_entry entry;
        bit [29:0] key;
        bit joins;
        int backlog;
        if (!frame.forward_mask[c]) continue;
        key = order_key(frame.ide, frame.id);
        backlog = held[c].size() - queued_count(c);

        // A frame joins the backlog behind a full queue or any backlog frame, and is dropped at the limit
        joins = queued_count(c) >= QUEUE_ENTRIES || backlog > 0;
        if (joins && backlog >= backlog_cap[c]) begin
          drops[c] = 1'b1;
          dropped[c]++;
          continue;
        end
        entry = new();
        entry.frame = frame;
        entry.destination = c;
        entry.key = key;
        entry.arrival_ns = frame.handover_ns;
        entry.queued_ns = frame.handover_ns;
        entry.serial = arrivals++;
        entry.queued = !joins;
        held[c].push_back(entry);
      end
      return drops;
    endfunction

    function bit same_content(ref_frame model, bit [28:0] id, bit ide, bit fdf, bit brs, bit esi, bit [3:0] dlc,
                              byte unsigned data[$]);
      bit [28:0] model_id = model.ide ? model.id : {18'b0, model.id[10:0]};
      bit [28:0] seen_id = ide ? id : {18'b0, id[10:0]};
      if (model_id != seen_id || model.ide != ide || model.fdf != fdf || model.brs != brs || model.esi != esi
          || model.dlc != dlc || model.data.size() != data.size()) return 1'b0;
      foreach (data[i]) if (data[i] != model.data[i]) return 1'b0;
      return 1'b1;
    endfunction

    // A frame handed to the controller of a channel, whose header beat was first offered at offer_ns. Returns
    // the matching entry, or null with the problem.
    function ref_forward_entry handover(int channel, bit [28:0] id, bit ide, bit fdf, bit brs, bit esi,
                                        bit [3:0] dlc, byte unsigned data[$], longint offer_ns,
                                        output string problem);
      bit [29:0] key = order_key(ide, id);
      int found = -1;
      problem = "";
      foreach (held[channel][i]) begin
        if (held[channel][i].in_controller || held[channel][i].key != key) continue;
        found = i;
        break;
      end
      if (found < 0) begin
        problem = $sformatf("no frame with ID 0x%0h%s is held for channel %0d", id, ide ? "x" : "", channel);
        return null;
      end
      if (!same_content(held[channel][found].frame, id, ide, fdf, brs, esi, dlc, data)) begin
        problem = $sformatf("frame with ID 0x%0h%s differs from the first held one of that ID, %s", id,
                            ide ? "x" : "", held[channel][found].frame.describe());
        return null;
      end

      // A lower key that was surely in the queue when the header was offered must have gone first
      foreach (held[channel][i]) begin
        ref_forward_entry other = held[channel][i];
        if (other.in_controller || !other.queued || other.key >= key) continue;
        if (other.queued_ns + arrival_max_ns < offer_ns) begin
          problem = $sformatf("ID 0x%0h offered at %0d ns ahead of %s, queued since %0d ns", id, offer_ns,
                              other.frame.describe(), other.queued_ns);
          return null;
        end
      end
      held[channel][found].in_controller = 1'b1;
      held[channel][found].queued = 1'b1;
      return held[channel][found];
    endfunction

    // Status of a handed-over frame. A done frame leaves the queue and a backlog frame takes its entry,
    // and an aborted frame competes again.
    function void status(ref_forward_entry entry, bit done);
      entry.in_controller = 1'b0;
      if (!done) return;
      entry.delivered = 1'b1;
      delivered[entry.destination]++;
      foreach (held[entry.destination][i]) begin
        if (held[entry.destination][i] == entry) begin
          held[entry.destination].delete(i);
          break;
        end
      end
      refill(entry.destination);
    endfunction

    function int held_count(int channel);
      return held[channel].size();
    endfunction
  endclass

  // Intake allowance of the packer, in linear ns (Slot calendar and packer, Calendars and cycle counters)
  localparam longint INTAKE_ALLOWANCE_NS = 1521;

  // Slots fire the packing lead less the intake allowance ahead of their container time, never after it
  function automatic longint firing_lead(longint packing_lead);
    return (packing_lead > INTAKE_ALLOWANCE_NS) ? packing_lead - INTAKE_ALLOWANCE_NS : 0;
  endfunction

  // One fired slot of a calendar
  // Start of the cycle base + n x cycle_time that holds a time, n negative before the base time
  function automatic longint cycle_floor(longint base_time, longint cycle_time, longint time_ns);
    longint cycles = (time_ns - base_time) / cycle_time;
    if (base_time + cycles * cycle_time > time_ns) cycles--;
    return base_time + cycles * cycle_time;
  endfunction

  class ref_slot;
    int     port;
    int     entry;
    int     stream;
    longint container_time;
    longint fire_ns;
  endclass

  // Lead-shifted cycle counter and calendar of one port
  class ref_calendar;
    int     port;
    longint from_ns;
    longint cycle_time;
    longint base_time;
    longint lead;
    longint offset[$];
    int     stream[$];

    // Slots whose container time lies in [from_ns, to_ns), in firing order
    function void slots(longint from_ns, longint to_ns, ref ref_slot result[$]);
      if (cycle_time <= 0 || offset.size() == 0) return;
      for (longint start = cycle_floor(base_time, cycle_time, from_ns); start < to_ns; start += cycle_time) begin
        foreach (offset[i]) begin
          ref_slot slot;
          longint time_ns = start + offset[i];
          if (time_ns < from_ns || time_ns >= to_ns) continue;
          slot = new();
          slot.port = port;
          slot.entry = i;
          slot.stream = stream[i];
          slot.container_time = time_ns;
          slot.fire_ns = time_ns - firing_lead(lead);
          result.push_back(slot);
        end
      end
    endfunction

    // First cycle start at or after a time, which may lie before the base time after a restart
    function longint first_start_at_or_after(longint time_ns);
      longint start = cycle_floor(base_time, cycle_time, time_ns);
      return (start < time_ns) ? start + cycle_time : start;
    endfunction
  endclass

  // Gate list entry
  class ref_gate_entry;
    longint interval;
    bit [7:0] gates;
    gate_operation_e operation;

    function bit [127:0] entry();
      bit [127:0] value = '0;
      value[31:0] = 32'(interval);
      value[39:32] = gates;
      value[41:40] = 2'(operation);
      return value;
    endfunction
  endclass

  // One entry as it runs in one cycle
  typedef struct {
    longint   start_ns;
    longint   end_ns;
    bit [7:0] gates;
    int       operation;
    int       index;
    longint   advance;
  } gate_span_t;

  // Gate schedule of one port: entries, cycle, hold and release advances
  class ref_schedule;
    longint        from_ns;
    ref_gate_entry entries[$];
    longint        cycle_time;
    longint        base_time;
    longint        hold_advance;
    longint        release_advance;

    // Entries of the cycle that starts at cycle_start, stretched and cut to the cycle
    function void spans(longint cycle_start, ref gate_span_t result[$]);
      longint start = cycle_start;
      longint cycle_end = cycle_start + cycle_time;
      foreach (entries[i]) begin
        gate_span_t span;
        longint finish;
        if (start >= cycle_end) break;
        if (entries[i].interval == 0) continue;
        finish = start + entries[i].interval;
        if (finish > cycle_end) finish = cycle_end;
        span.start_ns = start;
        span.end_ns = finish;
        span.gates = entries[i].gates;
        span.operation = int'(entries[i].operation);
        span.index = i;
        span.advance = (span.operation == GATE_SET_AND_HOLD) ? hold_advance
                     : (span.operation == GATE_SET_AND_RELEASE) ? release_advance : 0;
        result.push_back(span);
        start = finish;
      end
      // The last entry that runs always ends at the cycle end
      if (result.size() > 0) result[result.size()-1].end_ns = cycle_end;
    endfunction

    // Windows of class tc over the cycles that start in [from_ns, to_ns), as open and close times
    function void windows(int tc, longint from_ns, longint to_ns, ref longint opens[$], ref longint closes[$]);
      longint cycle;
      longint last_end = 0;
      bit open = 1'b0;
      if (cycle_time <= 0) return;
      cycle = (from_ns > base_time) ? (from_ns - base_time) / cycle_time : 0;
      for (longint start = base_time + cycle * cycle_time; start < to_ns; start += cycle_time) begin
        gate_span_t cycle_spans[$];
        spans(start, cycle_spans);
        foreach (cycle_spans[i]) begin
          bit now_open = cycle_spans[i].gates[tc];
          if (now_open && !open) opens.push_back(cycle_spans[i].start_ns);
          if (!now_open && open) closes.push_back(cycle_spans[i].start_ns);
          open = now_open;
          last_end = cycle_spans[i].end_ns;
        end
      end
      if (open) closes.push_back(last_end);
    endfunction

    // Hold events in [from_ns, to_ns): time and new level, in time order
    function void hold_events(longint from_ns, longint to_ns, ref longint times[$], ref bit levels[$]);
      longint cycle;
      if (cycle_time <= 0) return;
      cycle = (from_ns > base_time) ? (from_ns - base_time) / cycle_time : 0;
      for (longint start = base_time + cycle * cycle_time; start < to_ns + hold_advance + release_advance;
           start += cycle_time) begin
        gate_span_t cycle_spans[$];
        spans(start, cycle_spans);
        foreach (cycle_spans[i]) begin
          longint event_ns;
          if (cycle_spans[i].operation == GATE_SET_AND_HOLD) begin
            event_ns = cycle_spans[i].start_ns - hold_advance;
            if (event_ns >= from_ns && event_ns < to_ns) begin
              times.push_back(event_ns);
              levels.push_back(1'b1);
            end
          end else if (cycle_spans[i].operation == GATE_SET_AND_RELEASE) begin
            event_ns = cycle_spans[i].start_ns - release_advance;
            if (event_ns >= from_ns && event_ns < to_ns) begin
              times.push_back(event_ns);
              levels.push_back(1'b0);
            end
          end
        end
      end
      sort_events(times, levels);
    endfunction

    function void sort_events(ref longint times[$], ref bit levels[$]);
      for (int i = 1; i < times.size(); i++) begin
        for (int j = i; j > 0 && times[j-1] > times[j]; j--) begin
          longint t = times[j];
          bit l = levels[j];
          times[j] = times[j-1];
          levels[j] = levels[j-1];
          times[j-1] = t;
          levels[j-1] = l;
        end
      end
    endfunction

    // Adjusted base time of an arming at t_arm
    function longint adjusted_base(longint admin_base, longint admin_cycle, longint t_arm, longint lead);
      longint limit = t_arm + lead + 4096;
      longint cycles;
      if (admin_base >= limit) return admin_base;
      cycles = (limit - admin_base + admin_cycle - 1) / admin_cycle;
      return admin_base + cycles * admin_cycle;
    endfunction
  endclass

  // Wire time of a frame in ns
  function automatic longint wire_ns(int length, int byte_time);
    int padded = (length < MIN_FRAME_BYTES) ? MIN_FRAME_BYTES : length;
    return longint'(padded + WIRE_OVERHEAD_BYTES) * byte_time;
  endfunction

  // FRER sequence generation, one counter per stream
  class ref_sequencer;
    bit [15:0] next_number[NUM_STREAMS];

    function bit [15:0] take(int stream);
      bit [15:0] number = next_number[stream];
      next_number[stream] = number + 16'd1;
      return number;
    endfunction
  endclass

  // Counter expectations per set and index
  class ref_counters;
    longint stream_drops[int];
    longint channel_drops[int];
    longint port_drops[int];

    function void count_channel(int channel, int reason);
      int key = channel * 64 + reason;
      if (!channel_drops.exists(key)) channel_drops[key] = 0;
      channel_drops[key]++;
    endfunction

    function void count_stream(int stream, int reason);
      int key = stream * 64 + reason;
      if (!stream_drops.exists(key)) stream_drops[key] = 0;
      stream_drops[key]++;
    endfunction

    function void count_port(int port, int reason);
      int key = port * 64 + reason;
      if (!port_drops.exists(key)) port_drops[key] = 0;
      port_drops[key]++;
    endfunction

    function longint port_count(int port, int reason);
      int key = port * 64 + reason;
      return port_drops.exists(key) ? port_drops[key] : 0;
    endfunction

    function longint channel_count(int channel, int reason);
      int key = channel * 64 + reason;
      return channel_drops.exists(key) ? channel_drops[key] : 0;
    endfunction

    function longint stream_count(int stream, int reason);
      int key = stream * 64 + reason;
      return stream_drops.exists(key) ? stream_drops[key] : 0;
    endfunction
  endclass

endpackage
