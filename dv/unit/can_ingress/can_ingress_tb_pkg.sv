// CAN ingress testbench model

package can_ingress_tb_pkg;
  import kgw_pkg::*;

  localparam int EXACT_ENTRIES = 2048;
  localparam int WAY_ENTRIES = 512;
  localparam int MASKED_ENTRIES = 64;
  localparam int PROFILE_ENTRIES = 64;
  localparam int BUCKET_MASKED = 2048;
  localparam int BUCKET_DEFAULT = 2112;
  localparam int BUCKET_COUNT = 2118;
  localparam longint TOKENS_PER_BYTE = 64'd1000 * 64'd65536;

  // Rule result
  typedef struct {
    bit       stream_valid;
    bit [7:0] stream;
    bit [5:0] forward;
    bit [5:0] profile;
  } action_s;

  // One CAN frame as the controller hands it over
  typedef struct {
    int          channel;
    bit [28:0]   id;
    bit          ide;
    bit          fdf;
    bit          brs;
    bit          esi;
    bit [3:0]    dlc;
    bit [31:0]   sof_time;
    byte unsigned data[64];
  } frame_s;

  // One handover beat
  typedef struct {
    bit        first;
    bit        last;
    bit [31:0] data;
    bit [28:0] id;
    bit        ide;
    bit        fdf;
    bit        brs;
    bit        esi;
    bit [3:0]  dlc;
    bit [31:0] timestamp;
  } beat_s;

  // A packet the fabric sink should see
  typedef struct {
    int          serial;
    int          lane;
    int          dest;
    int          source;
    bit [95:0]   desc;
    byte unsigned record[$];
    bit          stream_valid;
    bit [7:0]    stream;
  } packet_s;

  // Data bytes of a DLC
  function automatic int data_length(bit [3:0] dlc, bit fdf);
    int fd_lengths[16] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64};
    if (!fdf) begin
      return (dlc > 8) ? 8 : int'(dlc);
    end
    return fd_lengths[dlc];
  endfunction

  function automatic int word_count(bit [3:0] dlc, bit fdf);
    return (data_length(dlc, fdf) + 3) / 4;
  endfunction

  function automatic int record_length(bit [3:0] dlc, bit fdf);
    return 12 + 4 * word_count(dlc, fdf);
  endfunction

  // Byte-wise CRC, most significant byte first, no reflection
  function automatic bit [31:0] key_crc(bit [63:0] key, bit [31:0] poly);
    bit [31:0] table_entries[256];
    bit [31:0] crc;
    for (int value = 0; value < 256; value++) begin
      bit [31:0] entry;
      entry = 32'(value) << 24;
      for (int step = 0; step < 8; step++) begin
        entry = entry[31] ? ((entry << 1) ^ poly) : (entry << 1);
      end
      table_entries[value] = entry;
    end
    crc = 32'hFFFF_FFFF;
    for (int shift = 56; shift >= 0; shift -= 8) begin
      bit [7:0] next_byte;
      next_byte = key[shift+:8];
      crc = (crc << 8) ^ table_entries[crc[31:24] ^ next_byte];
    end
    return crc;
  endfunction

  function automatic bit [32:0] frame_key(int channel, bit ide, bit [28:0] id);
    bit [28:0] clean_id;
    clean_id = ide ? id : {18'd0, id[10:0]};
    return {3'(channel), ide, clean_id};
  endfunction

  // Slot of a key in one way
  function automatic int way_slot(bit [32:0] key, int way);
    bit [31:0] crc;
    crc = key_crc({31'd0, key}, (way < 2) ? 32'h04C1_1DB7 : 32'h1EDC_6F41);
    return (way % 2 == 0) ? int'(crc[8:0]) : int'(crc[20:12]);
  endfunction

  function automatic action_s make_action(bit stream_valid, int stream, bit [5:0] forward, int profile);
    return '{stream_valid: stream_valid, stream: 8'(stream), forward: forward, profile: 6'(profile)};
  endfunction

  // Table entry layouts
  function automatic bit [127:0] rule_entry(bit valid, bit [32:0] key, bit [32:0] mask, action_s action);
    bit [127:0] entry;
    entry = '0;
    entry[32:0] = key;
    entry[63] = valid;
    entry[96:64] = mask;
    entry[104] = action.stream_valid;
    entry[110:105] = action.profile;
    entry[119:112] = action.stream;
    entry[125:120] = action.forward;
    return entry;
  endfunction

  function automatic action_s entry_to_action(bit [127:0] entry);
    action_s action;
    action.stream_valid = entry[104];
    action.profile = entry[110:105];
    action.stream = entry[119:112];
    action.forward = entry[125:120];
    return action;
  endfunction

  function automatic bit [127:0] profile_entry(bit unlimited, bit [23:0] rate, bit [15:0] burst);
    bit [127:0] entry;
    entry = '0;
    entry[23:0] = rate;
    entry[47:32] = burst;
    entry[63] = unlimited;
    return entry;
  endfunction

  // Record bytes of a frame
  function automatic void build_record(frame_s frame, ref byte unsigned record[$]);
    int length;
    int bytes;
    bit [28:0] id;
    length = record_length(frame.dlc, frame.fdf);
    bytes = data_length(frame.dlc, frame.fdf);
    id = frame.ide ? frame.id : {18'd0, frame.id[10:0]};
    record.delete();
    record.push_back(8'(length));
    record.push_back({3'(frame.channel), frame.ide, frame.fdf, frame.brs, frame.esi, 1'b0});
    record.push_back({frame.dlc, 4'd0});
    record.push_back(8'd0);
    record.push_back({3'd0, id[28:24]});
    record.push_back(id[23:16]);
    record.push_back(id[15:8]);
    record.push_back(id[7:0]);
    record.push_back(frame.sof_time[31:24]);
    record.push_back(frame.sof_time[23:16]);
    record.push_back(frame.sof_time[15:8]);
    record.push_back(frame.sof_time[7:0]);
    for (int index = 0; index < length - 12; index++) begin
      record.push_back((index < bytes) ? frame.data[index] : 8'd0);
    end
  endfunction

  // Handover beats of a well-formed frame
  function automatic void frame_beats(frame_s frame, ref beat_s beats[$]);
    beat_s beat;
    int words;
    words = word_count(frame.dlc, frame.fdf);
    beats.delete();
    beat = '{first: 1'b1, last: words == 0, data: $urandom, id: frame.id, ide: frame.ide, fdf: frame.fdf,
             brs: frame.brs, esi: frame.esi, dlc: frame.dlc, timestamp: frame.sof_time};
    beats.push_back(beat);
    for (int word = 0; word < words; word++) begin
      bit [31:0] value;
      for (int lane = 0; lane < 4; lane++) begin
        value[8*lane+:8] = frame.data[4*word+lane];
      end
      beat = '{first: 1'b0, last: word == words - 1, data: value, id: $urandom, ide: $urandom, fdf: $urandom,
               brs: $urandom, esi: $urandom, dlc: $urandom, timestamp: $urandom};
      beats.push_back(beat);
    end
  endfunction

  // Rule tables and token buckets
  class ingress_model;
    bit exact_valid[EXACT_ENTRIES];
    bit [32:0] exact_key[EXACT_ENTRIES];
    action_s exact_action[EXACT_ENTRIES];
    bit masked_valid[MASKED_ENTRIES];
    bit [32:0] masked_value[MASKED_ENTRIES];
    bit [32:0] masked_mask[MASKED_ENTRIES];
    action_s masked_action[MASKED_ENTRIES];
    action_s default_action[6];
    bit profile_unlimited[PROFILE_ENTRIES];
    bit [23:0] profile_rate[PROFILE_ENTRIES];
    bit [15:0] profile_burst[PROFILE_ENTRIES];
    longint bucket_tokens[BUCKET_COUNT];
    longint bucket_last[BUCKET_COUNT];
    bit bucket_full[BUCKET_COUNT];

    function new();
      reset();
    endfunction

    // State after the init sweep
    function void reset();
      action_s none;
      none = '{stream_valid: 0, stream: 0, forward: 0, profile: 0};
      foreach (exact_valid[index]) begin
        exact_valid[index] = 0;
        exact_key[index] = '0;
        exact_action[index] = none;
      end
      foreach (masked_valid[index]) begin
        masked_valid[index] = 0;
        masked_value[index] = '0;
        masked_mask[index] = '0;
        masked_action[index] = none;
      end
      foreach (default_action[index]) begin
        default_action[index] = none;
      end
      foreach (profile_unlimited[index]) begin
        profile_unlimited[index] = index == 0;
        profile_rate[index] = '0;
        profile_burst[index] = '0;
      end
      foreach (bucket_tokens[index]) begin
        bucket_tokens[index] = 0;
        bucket_last[index] = 0;
        bucket_full[index] = 0;
      end
    endfunction

    function longint cap(int profile);
      return longint'(profile_burst[profile]) * TOKENS_PER_BYTE;
    endfunction

    // A rule write fills its bucket
    function void write(int table_id, int index, bit [127:0] entry);
      case (table_id)
        0: begin
          exact_valid[index] = entry[63];
          exact_key[index] = entry[32:0];
          exact_action[index] = entry_to_action(entry);
          bucket_full[index] = 1;
        end
        1: begin
          masked_valid[index] = entry[63];
          masked_value[index] = entry[32:0];
          masked_mask[index] = entry[96:64];
          masked_action[index] = entry_to_action(entry);
          bucket_full[BUCKET_MASKED+index] = 1;
        end
        2: begin
          profile_unlimited[index] = entry[63];
          profile_rate[index] = entry[23:0];
          profile_burst[index] = entry[47:32];
        end
        default: begin
          default_action[index] = entry_to_action(entry);
          bucket_full[BUCKET_DEFAULT+index] = 1;
        end
      endcase
    endfunction

    function bit [127:0] read(int table_id, int index);
      case (table_id)
        0: return rule_entry(exact_valid[index], exact_key[index], '0, exact_action[index]);
        1: return rule_entry(masked_valid[index], masked_value[index], masked_mask[index], masked_action[index]);
        2: return profile_entry(profile_unlimited[index], profile_rate[index], profile_burst[index]);
        default: return rule_entry(0, '0, '0, default_action[index]);
      endcase
    endfunction

    // Exact, then lowest masked, then the channel default
    function void classify(int channel, bit ide, bit [28:0] id, output action_s action, output int bucket,
                           output bit matched);
      bit [32:0] key;
      key = frame_key(channel, ide, id);
      for (int way = 0; way < 4; way++) begin
        int index;
        index = way * WAY_ENTRIES + way_slot(key, way);
        if (exact_valid[index] && exact_key[index] == key) begin
          action = exact_action[index];
          bucket = index;
          matched = 1;
          return;
        end
      end
      for (int rule = 0; rule < MASKED_ENTRIES; rule++) begin
        if (masked_valid[rule] && ((key ^ masked_value[rule]) & masked_mask[rule]) == '0) begin
          action = masked_action[rule];
          bucket = BUCKET_MASKED + rule;
          matched = 1;
          return;
        end
      end
      action = default_action[channel];
      bucket = BUCKET_DEFAULT + channel;
      matched = 0;
    endfunction

    // Police a frame at its intake stamp, true when it passes
    function bit police(int bucket, int profile, longint stamp, int record_bytes);
      longint tokens;
      longint cost;
      longint difference;
      if (profile_unlimited[profile]) begin
        return 1;
      end
      if (bucket_full[bucket]) begin
        bucket_full[bucket] = 0;
        bucket_tokens[bucket] = cap(profile);
        bucket_last[bucket] = stamp;
      end
      difference = stamp - bucket_last[bucket];
      tokens = bucket_tokens[bucket];
      if (difference >= 0) begin
        tokens += longint'(difference) * longint'(profile_rate[profile]);
        bucket_last[bucket] = stamp;
      end
      if (tokens > cap(profile)) begin
        tokens = cap(profile);
      end
      cost = longint'(record_bytes) * TOKENS_PER_BYTE;
      if (tokens >= cost) begin
        bucket_tokens[bucket] = tokens - cost;
        return 1;
      end
      bucket_tokens[bucket] = tokens;
      return 0;
    endfunction

  endclass

  // Buffer manager answer to one allocation
  typedef struct {
    bit              ok;
    bit [10:0]       handle;
    longint unsigned due;
  } alloc_response_s;

  // Staged table write
  typedef struct {
    int         table_id;
    int         index;
    bit [127:0] entry;
  } table_write_s;

  // Rule key for the traffic generator
  typedef struct {
    int        channel;
    bit        ide;
    bit [28:0] id;
  } key_s;

  // Testbench state, scoreboard and access sequences
  class bench;
    virtual can_ingress_tb_if tb_vif;
    virtual kgw_csr_if csr_vif;
    virtual kgw_table_if tables_vif;
    ingress_model model;
    string test_name;

    // Time, counted at the rising edge
    longint unsigned cycle;
    longint unsigned monotonic64;
    longint unsigned linear64;
    int unsigned time_step_ns;
    longint unsigned watchdog_limit;
    int error_count;

    // Back-pressure and refusal controls
    int beat_gap_percent;
    int alloc_ready_percent;
    int write_ready_percent;
    int free_ready_percent;
    int fabric_ready_percent[2];
    int stat_ready_percent;
    int alloc_latency_min;
    int alloc_latency_max;
    int refuse_percent;
    bit refuse_account[NUM_ACCOUNTS];
    int refuse_nth;
    int alloc_counter;
    bit fabric_block[2];

    // Controllers
    // A paced frame waits until the previous frame of its channel is settled.
    beat_s tx_queue[NUM_CAN][$];
    bit beat_taken[NUM_CAN];
    bit driving[NUM_CAN];
    longint unsigned accept_cycle[NUM_CAN];
    bit pacing;
    beat_s paced_beats[NUM_CAN][$];
    int paced_sizes[NUM_CAN][$];

    // Intake protocol
    int in_mode[NUM_CAN];
    frame_s in_frame[NUM_CAN];
    int in_words[NUM_CAN];
    int in_received[NUM_CAN];
    bit in_report[NUM_CAN];
    bit in_fits[NUM_CAN];
    longint unsigned in_stamp[NUM_CAN];
    bit [NUM_CAN-1:0] enable_model;
    bit freeze_model;
    int frozen_headers[NUM_CAN];
    int frozen_words[NUM_CAN];

    // Expectations
    packet_s expected_packets[int][$];
    packet_s missing_copies[$];
    int expected_stats[int];
    int copy_drop_events[int];
    int unresolved_kind[NUM_CAN][$];
    longint unsigned last_beat_cycle[int];
    int next_serial;
    int outstanding_packets;
    int outstanding_stats;
    int frames_handed;
    int frames_accepted;
    int packets_seen;
    int events_seen;
    int copy_drops_seen;
    int channel_copy_drops;
    longint max_intake_clocks;
    longint unsigned last_complete_cycle;

    // Buffer manager model
    alloc_response_s alloc_queue[$];
    bit alloc_shown;
    bit cell_owned[NUM_CELLS];
    logic [255:0] cell_mem[NUM_CELLS];
    int free_pool[$];
    int cells_allocated;
    int cells_freed;
    int refusals;

    // Fabric sink model
    bit [10:0] lane_handles[2][$];
    bit [95:0] lane_desc[2];
    longint unsigned lane_head_cycle[2];

    // Tables and traffic
    table_write_s staged[$];
    longint unsigned pause_release_cycle;
    key_s traffic_keys[NUM_CAN][$];
    int traffic_sent;
    int traffic_malformed_percent;

    function new(virtual can_ingress_tb_if tb_vif, virtual kgw_csr_if csr_vif, virtual kgw_table_if tables_vif);
      this.tb_vif = tb_vif;
      this.csr_vif = csr_vif;
      this.tables_vif = tables_vif;
      model = new();
      watchdog_limit = 400000;
      time_step_ns = 3;
      beat_gap_percent = 20;
      alloc_ready_percent = 70;
      write_ready_percent = 70;
      free_ready_percent = 70;
      fabric_ready_percent = '{70, 70};
      stat_ready_percent = 70;
      alloc_latency_min = 1;
      alloc_latency_max = 8;
      refuse_nth = -1;
      enable_model = '1;
      pacing = 1;
    endfunction

    function void report_error(string message);
      $display("ERROR [%0d] %s", cycle, message);
      error_count++;
      if (error_count > 20) begin
        $fatal(1, "ERROR too many errors");
      end
    endfunction

    function void progress(string what);
      $display("[%0d] %s: %s (frames %0d, packets %0d, events %0d)", cycle, test_name, what, frames_handed,
               packets_seen, events_seen);
    endfunction

    static function int stat_key(int set, int index, int counter);
      return (set << 14) | (index << 6) | counter;
    endfunction

    static function string stat_name(int key);
      return $sformatf("set %0d index %0d counter %0d", key >> 14, (key >> 6) & 255, key & 63);
    endfunction

    static function int packet_key(int lane, int dest, int source);
      return lane * 64 + dest * 8 + source;
    endfunction

    function void expect_stat(int set, int index, int counter);
      int key;
      key = stat_key(set, index, counter);
      if (expected_stats.exists(key)) begin
        expected_stats[key]++;
      end else begin
        expected_stats[key] = 1;
      end
      outstanding_stats++;
    endfunction

    // Expected outputs of one complete, stored frame
    function void process_frame(frame_s frame, longint unsigned stamp, longint unsigned done_cycle);
      action_s action;
      int bucket;
      bit matched;
      bit [5:0] forward;
      int length;
      int serial;
      byte unsigned record[$];
      can_header_t header;

      model.classify(frame.channel, frame.ide, frame.id, action, bucket, matched);
      forward = action.forward & ~(6'd1 << frame.channel);
      length = record_length(frame.dlc, frame.fdf);
      frames_handed++;

      if (!action.stream_valid && forward == 0) begin
        expect_stat(STAT_SET_CHANNEL, frame.channel, DROP_NO_RULE);
        unresolved_kind[frame.channel].push_back(DROP_NO_RULE);
        return;
      end

      if (!model.police(bucket, action.profile, longint'(stamp), length)) begin
        expect_stat(STAT_SET_CHANNEL, frame.channel, DROP_POLICED);
        if (action.stream_valid) begin
          expect_stat(STAT_SET_STREAM, action.stream, DROP_POLICED);
        end
        unresolved_kind[frame.channel].push_back(DROP_POLICED);
        return;
      end

      frames_accepted++;
      expect_stat(STAT_SET_CHANNEL, frame.channel, STAT_FRAMES_IN);
      unresolved_kind[frame.channel].push_back(STAT_FRAMES_IN);
      build_record(frame, record);
      serial = next_serial++;
      last_beat_cycle[serial] = done_cycle;
      header = '{id: frame.ide ? frame.id : {18'd0, frame.id[10:0]}, ide: frame.ide, fdf: frame.fdf,
                 brs: frame.brs, esi: frame.esi, dlc: frame.dlc};

      for (int dest = -1; dest < int'(NUM_CAN); dest++) begin
        packet_s packet;
        if (dest < 0 ? !action.stream_valid : !forward[dest]) begin
          continue;
        end
        packet.serial = serial;
        packet.lane = (dest < 0) ? 0 : 1;
        packet.dest = (dest < 0) ? 0 : dest;
        packet.source = frame.channel;
        if (dest < 0) begin
          desc_packer_t desc;
          desc = '{reserved: '0, stream: action.stream, channel: 3'(frame.channel), length: 7'(length),
                   sof_time: frame.sof_time, intake_age: stamp[31:0]};
          packet.desc = desc;
        end else begin
          desc_can_egress_t desc;
          desc = '{reserved: '0, local_forward: 1'b1, stream: action.stream_valid ? action.stream : 8'd0,
                   channel: 3'(dest), length: 7'(length), header: header, launch_time: '0};
          packet.desc = desc;
        end
        packet.record = record;
        packet.stream_valid = action.stream_valid;
        packet.stream = action.stream;
        expected_packets[packet_key(packet.lane, packet.dest, packet.source)].push_back(packet);
        outstanding_packets++;
      end
    endfunction

    function void intake_complete(int channel);
      if (!in_report[channel]) begin
        return;
      end
      if (!in_fits[channel]) begin
        expect_stat(STAT_SET_CHANNEL, channel, DROP_CONGESTED);
        return;
      end
      if (freeze_model) begin
        frozen_headers[channel]++;
        frozen_words[channel] += in_words[channel];
      end
      last_complete_cycle = cycle;
      process_frame(in_frame[channel], in_stamp[channel], cycle);
    endfunction

    function void malformed(int channel, bit report);
      if (report) begin
        expect_stat(STAT_SET_CHANNEL, channel, DROP_MALFORMED);
      end
    endfunction

    // Take one accepted handover beat
    // The intake state is 0 when idle, 1 in an open frame and 2 while discarding up to a header.
    function void intake_beat(int channel, beat_s beat);
      if (beat.first) begin
        int words;

        // Close a frame cut short by this header
        if (in_mode[channel] == 1) begin
          malformed(channel, in_report[channel]);
        end

        // Open a frame from the header
        words = word_count(beat.dlc, beat.fdf);
        in_frame[channel].channel = channel;
        in_frame[channel].id = beat.id;
        in_frame[channel].ide = beat.ide;
        in_frame[channel].fdf = beat.fdf;
        in_frame[channel].brs = beat.brs;
        in_frame[channel].esi = beat.esi;
        in_frame[channel].dlc = beat.dlc;
        in_frame[channel].sof_time = beat.timestamp;
        foreach (in_frame[channel].data[index]) begin
          in_frame[channel].data[index] = 8'd0;
        end
        in_words[channel] = words;
        in_received[channel] = 0;
        in_report[channel] = enable_model[channel];
        in_stamp[channel] = monotonic64;
        in_fits[channel] = !freeze_model || (frozen_headers[channel] < 4 && frozen_words[channel] + words <= 32);

        // Finish or flag a frame of no data words
        if (words == 0 && beat.last) begin
          intake_complete(channel);
          in_mode[channel] = 0;
        end else if (words == 0 || beat.last) begin
          malformed(channel, in_report[channel]);
          in_mode[channel] = beat.last ? 0 : 2;
        end else begin
          in_mode[channel] = 1;
        end
      end else if (in_mode[channel] == 1) begin
        bit final_word;

        // Store a data word
        for (int lane = 0; lane < 4; lane++) begin
          in_frame[channel].data[4*in_received[channel]+lane] = beat.data[8*lane+:8];
        end
        in_received[channel]++;
        final_word = in_received[channel] == in_words[channel];

        if (beat.last && final_word) begin
          intake_complete(channel);
          in_mode[channel] = 0;
        end else if (beat.last || final_word) begin
          malformed(channel, in_report[channel]);
          in_mode[channel] = beat.last ? 0 : 2;
        end
      end else if (in_mode[channel] == 0) begin
        malformed(channel, enable_model[channel]);
        in_mode[channel] = 2;
      end
    endfunction

    // Compare one received packet with the oldest matching expectation
    function void packet_received(int lane, bit [95:0] desc, bit [10:0] handles[$], longint unsigned head_cycle);
      byte unsigned bytes[$];
      int source;
      int dest;
      int key;
      int found;
      int length;
      desc_can_egress_t egress_desc;
      desc_packer_t packer_desc;

      // Read the record from its cells
      packets_seen++;
      foreach (handles[index]) begin
        for (int position = 0; position < 32; position++) begin
          bytes.push_back(cell_mem[handles[index]][8*position+:8]);
        end
      end

      // Check the length and the padding
      packer_desc = desc;
      egress_desc = desc;
      length = (lane == 0) ? int'(packer_desc.length) : int'(egress_desc.length);
      if (handles.size() != (length + 31) / 32) begin
        report_error($sformatf("lane %0d packet of %0d cells for a %0d-byte record", lane, handles.size(), length));
      end
      for (int position = length; position < bytes.size(); position++) begin
        if (bytes[position] != 0) begin
          report_error($sformatf("lane %0d record byte %0d past the record is %02x", lane, position, bytes[position]));
          break;
        end
      end

      // Find the expected packet
      source = bytes[1] >> 5;
      dest = (lane == 0) ? 0 : int'(egress_desc.channel);
      key = packet_key(lane, dest, source);
      found = -1;
      if (expected_packets.exists(key)) begin
        for (int index = 0; index < expected_packets[key].size(); index++) begin
          packet_s candidate;
          bit same;
          candidate = expected_packets[key][index];
          same = candidate.desc == desc && candidate.record.size() <= bytes.size();
          if (same) begin
            foreach (candidate.record[position]) begin
              if (candidate.record[position] != bytes[position]) begin
                same = 0;
              end
            end
          end
          if (same) begin
            found = index;
            break;
          end
        end
      end

      // Report an unexpected packet
      if (found < 0) begin
        report_error($sformatf("unexpected packet lane %0d dest %0d source %0d desc %h", lane, dest, source, desc));
        if (expected_packets.exists(key) && expected_packets[key].size() > 0) begin
          $display("  oldest expected desc %h", expected_packets[key][0].desc);
        end
        return;
      end

      // Keep the copies it overtook as missing
      for (int index = 0; index < found; index++) begin
        missing_copies.push_back(expected_packets[key][index]);
      end

      // Track the intake latency
      if (lane == 0) begin
        longint clocks;
        clocks = longint'(head_cycle) - longint'(last_beat_cycle[expected_packets[key][found].serial]);
        if (clocks > max_intake_clocks) begin
          max_intake_clocks = clocks;
        end
      end

      // Retire it and the copies before it
      outstanding_packets -= found + 1;
      for (int index = 0; index <= found; index++) begin
        void'(expected_packets[key].pop_front());
      end
    endfunction

    function void stat_received(stat_event_t event_data);
      int key;
      int channel;
      key = stat_key(event_data.set, event_data.index, event_data.counter);
      events_seen++;
      if (expected_stats.exists(key) && expected_stats[key] > 0) begin
        expected_stats[key]--;
        outstanding_stats--;
        if (expected_stats[key] == 0) begin
          expected_stats.delete(key);
        end
      end else if (event_data.counter == STAT_COUNTER_W'(DROP_NO_BUFFER)
                   || event_data.counter == STAT_COUNTER_W'(DROP_CONGESTED)) begin
        copy_drops_seen++;
        if (event_data.set == STAT_SET_CHANNEL) begin
          channel_copy_drops++;
        end
        if (copy_drop_events.exists(key)) begin
          copy_drop_events[key]++;
        end else begin
          copy_drop_events[key] = 1;
        end
        return;
      end else begin
        report_error($sformatf("unexpected statistics event %s", stat_name(key)));
        return;
      end

      // The first event of a frame on its channel set settles that channel's oldest frame
      if (event_data.set != STAT_SET_CHANNEL || !(event_data.counter == STAT_FRAMES_IN
          || event_data.counter == STAT_COUNTER_W'(DROP_NO_RULE) || event_data.counter == STAT_COUNTER_W'(DROP_POLICED))) begin
        return;
      end
      channel = int'(event_data.index);
      if (unresolved_kind[channel].size() == 0) begin
        report_error($sformatf("verdict event with no frame pending: %s", stat_name(key)));
        return;
      end
      if (unresolved_kind[channel][0] != int'(event_data.counter)) begin
        report_error($sformatf("channel %0d verdict %0d out of order, expected %0d", channel, event_data.counter,
                               unresolved_kind[channel][0]));
      end
      void'(unresolved_kind[channel].pop_front());
    endfunction

    // Every copy that never arrived must be counted as dropped, once per set
    function void reconcile_drops();
      foreach (missing_copies[index]) begin
        packet_s copy;
        int reason;
        bit found;

        // Find a channel drop event for the copy
        copy = missing_copies[index];
        found = 0;
        reason = 0;
        foreach (copy_drop_events[key]) begin
          if (!found && copy_drop_events[key] > 0 && (key >> 14) == STAT_SET_CHANNEL
              && ((key >> 6) & 255) == copy.source
              && ((key & 63) == DROP_NO_BUFFER || ((key & 63) == DROP_CONGESTED && copy.lane == 1))) begin
            reason = key & 63;
            copy_drop_events[key]--;
            found = 1;
          end
        end
        if (!found) begin
          report_error($sformatf("copy lane %0d dest %0d source %0d never arrived and was not counted",
                                 copy.lane, copy.dest, copy.source));
          continue;
        end

        // Find its stream drop event
        if (copy.stream_valid) begin
          int stream_key;
          stream_key = stat_key(STAT_SET_STREAM, copy.stream, reason);
          if (copy_drop_events.exists(stream_key) && copy_drop_events[stream_key] > 0) begin
            copy_drop_events[stream_key]--;
          end else begin
            report_error($sformatf("dropped copy of stream %0d not counted on the stream", copy.stream));
          end
        end
      end

      // Check that no drop event is left over
      missing_copies.delete();
      channel_copy_drops = 0;
      foreach (copy_drop_events[key]) begin
        if (copy_drop_events[key] != 0) begin
          report_error($sformatf("%0d drop events with no missing copy: %s", copy_drop_events[key], stat_name(key)));
        end
      end
      copy_drop_events.delete();
    endfunction

    // Copies that can no longer arrive count as missing
    function void flush_expected_packets();
      foreach (expected_packets[key]) begin
        for (int index = 0; index < expected_packets[key].size(); index++) begin
          missing_copies.push_back(expected_packets[key][index]);
        end
        outstanding_packets -= expected_packets[key].size();
        expected_packets[key].delete();
      end
    endfunction

    // Settled once every copy still expected is one that was counted as dropped
    function bit traffic_idle();
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        if (tx_queue[channel].size() > 0 || unresolved_kind[channel].size() > 0 || paced_sizes[channel].size() > 0) begin
          return 0;
        end
      end
      return outstanding_stats == 0 && outstanding_packets + missing_copies.size() == channel_copy_drops;
    endfunction

    function void dump_outstanding();
      foreach (expected_stats[key]) begin
        $display("  still expected: %0d x %s", expected_stats[key], stat_name(key));
      end
      foreach (expected_packets[key]) begin
        if (expected_packets[key].size() > 0) begin
          $display("  still expected: %0d packets for lane %0d dest %0d source %0d", expected_packets[key].size(),
                   key / 64, (key / 8) % 8, key % 8);
        end
      end
    endfunction

    // Reset the block models with the unit
    // The CAN controllers keep running through the reset.
    function void reset_models();
      alloc_queue.delete();
      alloc_shown = 0;
      free_pool.delete();
      for (int handle = 0; handle < NUM_CELLS; handle++) begin
        cell_owned[handle] = 0;
        free_pool.push_back(handle);
      end
      for (int lane = 0; lane < 2; lane++) begin
        lane_handles[lane].delete();
      end
      expected_packets.delete();
      missing_copies.delete();
      expected_stats.delete();
      copy_drop_events.delete();
      channel_copy_drops = 0;
      outstanding_packets = 0;
      outstanding_stats = 0;
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        unresolved_kind[channel].delete();
        in_mode[channel] = 2;
      end
      enable_model = '1;
      model.reset();
    endfunction

    task wait_clocks(int clocks);
      repeat (clocks) @(negedge tb_vif.clk);
    endtask

    task apply_reset(int clocks);
      @(negedge tb_vif.clk);
      tb_vif.rst_n = 1'b0;
      repeat (clocks) @(negedge tb_vif.clk);
      reset_models();
      tb_vif.rst_n = 1'b1;
    endtask

    task wait_init();
      int clocks;
      clocks = 0;
      while (!tb_vif.init_done) begin
        @(negedge tb_vif.clk);
        clocks++;
      end
      if (clocks > INIT_SWEEP_CYCLES) begin
        report_error($sformatf("init sweep took %0d clocks", clocks));
      end
    endtask

    // One register access
    task csr_access(bit write, int address, bit [31:0] wdata, output bit [31:0] rdata, output bit error);
      csr_vif.req_valid <= 1'b1;
      csr_vif.req_write <= write;
      csr_vif.req_addr <= CSR_ADDR_W'(address);
      csr_vif.req_wdata <= wdata;
      do begin
        @(posedge tb_vif.clk);
      end while (!csr_vif.req_ready);
      @(negedge tb_vif.clk);
      csr_vif.req_valid <= 1'b0;
      while (!csr_vif.resp_valid) begin
        @(posedge tb_vif.clk);
      end
      rdata = csr_vif.resp_rdata;
      error = csr_vif.resp_error;
      @(negedge tb_vif.clk);
    endtask

    task csr_expect(bit write, int address, bit [31:0] wdata, bit [31:0] expected, bit expected_error);
      bit [31:0] rdata;
      bit error;
      csr_access(write, address, wdata, rdata, error);
      if (error != expected_error || (!write && !error && rdata != expected)) begin
        report_error($sformatf("register %03x %s: data %h error %0d, expected %h error %0d", address,
                               write ? "write" : "read", rdata, error, expected, expected_error));
      end
    endtask

    task set_enable(bit [5:0] mask);
      bit [31:0] rdata;
      bit error;
      csr_access(1, 0, {26'd0, mask}, rdata, error);
      if (error) begin
        report_error("CONTROL write refused");
      end
      enable_model = mask;
    endtask

    // One table access
    task table_access(bit write, int table_id, int index, bit [127:0] wdata, output bit [127:0] rdata,
                      output bit error);
      tables_vif.req_valid <= 1'b1;
      tables_vif.req_write <= write;
      tables_vif.req_table <= table_id_e'(table_id);
      tables_vif.req_index <= TABLE_INDEX_W'(index);
      tables_vif.req_data <= wdata;
      do begin
        @(posedge tb_vif.clk);
      end while (!tables_vif.req_ready);
      @(negedge tb_vif.clk);
      tables_vif.req_valid <= 1'b0;
      while (!tables_vif.resp_valid) begin
        @(posedge tb_vif.clk);
      end
      rdata = tables_vif.resp_data;
      error = tables_vif.resp_error;
      @(negedge tb_vif.clk);
    endtask

    task table_check(int table_id, int index);
      bit [127:0] rdata;
      bit error;
      table_access(0, table_id, index, '0, rdata, error);
      if (error || rdata != model.read(table_id, index)) begin
        report_error($sformatf("table %0d entry %0d reads %h error %0d, expected %h", table_id, index, rdata, error,
                               model.read(table_id, index)));
      end
    endtask

    function void stage(int table_id, int index, bit [127:0] entry);
      staged.push_back('{table_id: table_id, index: index, entry: entry});
    endfunction

    // Apply staged writes inside a commit pause, in the model when the pause is asked for
    task commit(int hold_clocks = 0);
      int clocks;
      bit [127:0] rdata;
      bit error;

      // Ask for the pause and update the model
      @(negedge tb_vif.clk);
      tables_vif.pause_request <= 1'b1;
      foreach (staged[index]) begin
        model.write(staged[index].table_id, staged[index].index, staged[index].entry);
      end

      // Wait for the pause
      clocks = 0;
      do begin
        @(posedge tb_vif.clk);
        clocks++;
      end while (!tables_vif.paused);
      if (clocks > 64) begin
        report_error($sformatf("paused after %0d clocks", clocks));
      end

      // Write the staged entries
      @(negedge tb_vif.clk);
      foreach (staged[index]) begin
        table_access(1, staged[index].table_id, staged[index].index, staged[index].entry, rdata, error);
        if (error) begin
          report_error($sformatf("table %0d write %0d refused", staged[index].table_id, staged[index].index));
        end
      end

      // Hold, then release the pause
      staged.delete();
      repeat (hold_clocks) @(negedge tb_vif.clk);
      tables_vif.pause_request <= 1'b0;
      pause_release_cycle = cycle;
      do begin
        @(posedge tb_vif.clk);
      end while (tables_vif.paused);
      @(negedge tb_vif.clk);
    endtask

    // Place an exact rule in the first way, from the preferred one, with a free slot
    function int place_exact(int channel, bit ide, bit [28:0] id, action_s action, int preferred_way = 0);
      bit [32:0] key;
      key = frame_key(channel, ide, id);
      for (int attempt = 0; attempt < 4; attempt++) begin
        int way;
        int index;
        bit taken;
        way = (preferred_way + attempt) % 4;
        index = way * WAY_ENTRIES + way_slot(key, way);
        taken = model.exact_valid[index];
        foreach (staged[entry]) begin
          if (staged[entry].table_id == 0 && staged[entry].index == index) begin
            taken = 1;
          end
        end
        if (!taken) begin
          stage(0, index, rule_entry(1, key, '0, action));
          return index;
        end
      end
      return -1;
    endfunction

    // Traffic helpers
    function frame_s random_frame(int channel, bit ide, bit [28:0] id);
      frame_s frame;
      frame.channel = channel;
      frame.ide = ide;
      frame.id = ide ? id : {18'($urandom), id[10:0]};
      frame.fdf = 1'($urandom_range(1));
      frame.brs = frame.fdf ? 1'($urandom) : 1'b0;
      frame.esi = frame.fdf ? 1'($urandom) : 1'b0;
      frame.dlc = 4'($urandom);
      frame.sof_time = $urandom;
      foreach (frame.data[index]) begin
        frame.data[index] = 8'($urandom);
      end
      return frame;
    endfunction

    function void queue_beats(int channel, beat_s beats[$]);
      if (pacing) begin
        foreach (beats[index]) begin
          paced_beats[channel].push_back(beats[index]);
        end
        paced_sizes[channel].push_back(beats.size());
      end else begin
        foreach (beats[index]) begin
          tx_queue[channel].push_back(beats[index]);
        end
      end
    endfunction

    // Hand the next paced frame to an idle controller
    function void release_paced(int channel);
      if (tx_queue[channel].size() == 0 && !driving[channel] && unresolved_kind[channel].size() == 0
          && paced_sizes[channel].size() > 0) begin
        repeat (paced_sizes[channel].pop_front()) begin
          tx_queue[channel].push_back(paced_beats[channel].pop_front());
        end
      end
    endfunction

    function void send_frame(frame_s frame);
      beat_s beats[$];
      frame_beats(frame, beats);
      queue_beats(frame.channel, beats);
    endfunction

    function key_s random_key(int channel);
      key_s key;
      key.channel = channel;
      key.ide = 1'($urandom_range(1));
      key.id = key.ide ? 29'($urandom) : 29'($urandom_range(2047));
      return key;
    endfunction

    // A malformed handover of one of six kinds
    function void send_malformed(int channel, int kind);
      beat_s beats[$];
      beat_s beat;
      beat = '{first: 1'b1, last: 1'b0, data: $urandom, id: 29'($urandom), ide: 1'b1, fdf: 1'b0, brs: 1'b0,
               esi: 1'b0, dlc: 4'd8, timestamp: $urandom};
      case (kind)
        0: begin
          // Last on the first of two words
          beats.push_back(beat);
          beat.first = 0;
          beat.last = 1;
          beats.push_back(beat);
        end
        1: begin
          // No last on the word the DLC calls last, then one more word
          beat.dlc = 4'd4;
          beats.push_back(beat);
          beat.first = 0;
          beats.push_back(beat);
          beat.last = 1;
          beats.push_back(beat);
        end
        2: begin
          // A header beat cuts the frame short
          beats.push_back(beat);
          beat.first = 0;
          beats.push_back(beat);
        end
        5: begin
          // No last where the DLC ends it, then a long tail of words
          beats.push_back(beat);
          beat.first = 0;
          repeat (40) beats.push_back(beat);
          beat.last = 1;
          beats.push_back(beat);
        end
        3: begin
          // Payload beats with no header
          beat.first = 0;
          beats.push_back(beat);
          beat.last = 1;
          beats.push_back(beat);
        end
        default: begin
          // No data but no last on the header, then a stray word
          beat.dlc = 4'd0;
          beats.push_back(beat);
          beat.first = 0;
          beat.last = 1;
          beats.push_back(beat);
        end
      endcase
      queue_beats(channel, beats);
    endfunction

    // Wait for every frame to be settled, then account for dropped copies
    task wait_idle(int limit = 200000);
      int clocks;
      clocks = 0;
      while (!traffic_idle()) begin
        @(negedge tb_vif.clk);
        clocks++;
        if (clocks > limit) begin
          report_error($sformatf("traffic did not drain: %0d packets and %0d events outstanding",
                                 outstanding_packets, outstanding_stats));
          dump_outstanding();
          $fatal(1, "ERROR traffic stuck");
        end
      end
      repeat (50) @(negedge tb_vif.clk);
      flush_expected_packets();
      reconcile_drops();
    endtask

    // Keep every channel busy with one frame in flight each
    task run_traffic(int frame_target, int gap_max);
      int wait_left[NUM_CAN];
      foreach (wait_left[channel]) begin
        wait_left[channel] = $urandom_range(gap_max);
      end
      traffic_sent = 0;
      while (traffic_sent < frame_target) begin
        @(negedge tb_vif.clk);
        for (int channel = 0; channel < NUM_CAN; channel++) begin
          if (wait_left[channel] > 0) begin
            wait_left[channel]--;
          end else if (tb_vif.rst_n && tx_queue[channel].size() == 0 && !driving[channel]
                       && unresolved_kind[channel].size() == 0 && traffic_keys[channel].size() > 0) begin
            if ($urandom_range(99) < traffic_malformed_percent) begin
              send_malformed(channel, $urandom_range(5));
            end else begin
              key_s key;
              key = traffic_keys[channel][$urandom_range(traffic_keys[channel].size() - 1)];
              send_frame(random_frame(channel, key.ide, key.id));
            end
            traffic_sent++;
            wait_left[channel] = $urandom_range(gap_max);
            if (traffic_sent % 500 == 0) begin
              progress($sformatf("%0d frames sent", traffic_sent));
            end
          end
        end
      end
    endtask

  endclass

endpackage
