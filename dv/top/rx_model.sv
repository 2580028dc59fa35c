// Khondalite-GW receive path model

package kgw_rx_pkg;
  timeunit 1ns; timeprecision 1ps;
  import kgw_ref_pkg::*;

  localparam bit [15:0] ETHERTYPE_PTP = 16'h88F7;
  localparam int MAX_FRAME_BYTES = 1536;
  localparam int CELL_BYTES = 32;
  localparam int NUM_CELLS = 2048;
  localparam int NUM_ACCOUNTS = 264;
  localparam int ACCOUNT_PORT_TO_HOST = 257;
  localparam int ACCOUNT_LOCAL_FORWARD = 258;
  localparam int TICK_BITS = 22;
  localparam int CLOCK_NS = 3;

  // Counter sets and event ids of the statistics chapter
  localparam int SET_STREAM = 0;
  localparam int SET_CHANNEL = 1;
  localparam int SET_PORT = 2;
  localparam int STAT_FRAMES_IN = 32;
  localparam int STAT_FRAMES_OUT = 33;
  localparam int STAT_FRER_PASSED = 34;
  localparam int STAT_FRER_DISCARDED = 35;
  localparam int STAT_FRER_OUT_OF_ORDER = 36;
  localparam int STAT_FRER_ROGUE = 37;
  localparam int STAT_FRER_LOST = 38;
  localparam int STAT_FRER_RESETS = 39;
  localparam int STAT_FRER_TAGLESS = 40;
  localparam int STAT_METER_YELLOW = 41;
  localparam int STAT_LATE = 42;
  localparam int STAT_STALE_STATUS = 43;
  localparam int STAT_ABORTS = 44;

  // Time after a container's last beat within which its copies reach CAN egress
  localparam longint ENTRY_WINDOW_NS = 4000;
  localparam longint ENTRY_WINDOW_PER_RECORD_NS = 30;

  typedef enum int {
    FRER_PASS = 0,
    FRER_DISCARD = 1,
    FRER_ROGUE = 2
  } frer_verdict_e;

  // Wrap-safe 32-bit comparison: now is at or after target
  function automatic bit time_reached(bit [31:0] now, bit [31:0] target);
    bit [31:0] difference = now - target;
    return !difference[31];
  endfunction

  function automatic int record_length_of(bit fdf, bit [3:0] dlc);
    return 12 + 4 * ((dlc_length(fdf, dlc) + 3) / 4);
  endfunction

  function automatic int cells_of(int bytes);
    return (bytes + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  // ID order key {base, IDE, extension}
  function automatic bit [29:0] order_key(bit ide, bit [28:0] id);
    return ide ? {id[28:18], 1'b1, id[17:0]} : {id[10:0], 1'b0, 18'b0};
  endfunction

  // Counters by set, index and id
  class rx_counters;
    longint value[longint];

    function longint key(int set, int index, int id);
      return (longint'(set) << 32) | (longint'(index) << 8) | longint'(id);
    endfunction

    function void add(int set, int index, int id);
      longint k = key(set, index, id);
      if (!value.exists(k)) value[k] = 0;
      value[k]++;
    endfunction

    function longint get(int set, int index, int id);
      longint k = key(set, index, id);
      return value.exists(k) ? value[k] : 0;
    endfunction
  endclass

  // Stream filter entry of one port
  class rx_filter;
    bit       enable;
    bit       container;
    int       max_sdu = 1536;
    int       gate_mode;
    int       gate_tc;
    bit       sticky_enable;
    bit       sticky_closed;
    bit       meter_enable;
    int       meter;

    function bit [127:0] entry();
      bit [127:0] value = '0;
      value[0] = enable;
      value[1] = container;
      value[27:16] = 12'(max_sdu);
      value[33:32] = 2'(gate_mode);
      value[38:36] = 3'(gate_tc);
      value[40] = sticky_enable;
      value[41] = sticky_closed;
      value[48] = meter_enable;
      value[63:56] = 8'(meter);
      return value;
    endfunction
  endclass

  // Two-rate three-color meter, tokens in 1/65,536,000 byte
  class rx_meter;
    longint cir;
    longint cbs;
    longint eir;
    longint ebs;
    longint committed;
    longint excess;
    bit [31:0] last_ns;

    function bit [127:0] entry();
      bit [127:0] value = '0;
      value[23:0] = 24'(cir);
      value[47:32] = 16'(cbs);
      value[87:64] = 24'(eir);
      value[111:96] = 16'(ebs);
      return value;
    endfunction

    function void fill(bit [31:0] now_ns);
      committed = cbs * TOKENS_PER_BYTE;
      excess = ebs * TOKENS_PER_BYTE;
      last_ns = now_ns;
    endfunction

    // 0 green, 1 yellow, 2 red
    function int color(int length, bit [31:0] now_ns);
      longint cost = longint'(length) * TOKENS_PER_BYTE;
      if (time_reached(now_ns, last_ns)) begin
        longint elapsed = longint'(now_ns - last_ns);
        committed += cir * elapsed;
        excess += eir * elapsed;
        last_ns = now_ns;
      end
      if (committed > cbs * TOKENS_PER_BYTE) committed = cbs * TOKENS_PER_BYTE;
      if (excess > ebs * TOKENS_PER_BYTE) excess = ebs * TOKENS_PER_BYTE;
      if (committed >= cost) begin
        committed -= cost;
        return 0;
      end
      if (excess >= cost) begin
        excess -= cost;
        return 1;
      end
      return 2;
    endfunction
  endclass

  // Identification, filter and meter tables of one port
  class rx_port;
    int       handle[bit [63:0]];
    rx_filter filter[NUM_STREAMS];
    rx_meter  meter[NUM_STREAMS];
    bit       unmatched_to_host;

    function new();
      foreach (filter[s]) filter[s] = new();
      foreach (meter[m]) meter[m] = new();
    endfunction
  endclass

  // IEEE 802.1CB vector recovery of one stream
  class rx_frer_stream;
    bit        enable;
    int        length = 2;
    longint    timeout;
    bit        take_any = 1'b1;
    bit [15:0] recovery = 16'hFFFF;
    bit [31:0] history;
    bit [21:0] stamp_early;
    bit [21:0] stamp_late;

    function void recovery_reset();
      take_any = 1'b1;
      recovery = 16'hFFFF;
      history = '0;
    endfunction

    // The stamp and the tick of a request are each known to within a few clocks, so an expiry is
    // decided for the earliest and the latest reading
    function bit expired(bit [21:0] tick_early, bit [21:0] tick_late, output bit open);
      bit [21:0] age_low = tick_early - stamp_late;
      bit [21:0] age_high = tick_late - stamp_early;
      bit surely = enable && !take_any && timeout != 0 && longint'(age_low) >= timeout;
      bit maybe = enable && !take_any && timeout != 0 && longint'(age_high) >= timeout;
      open = surely != maybe;
      return maybe;
    endfunction

    function void set_stamp(bit [21:0] tick_early, bit [21:0] tick_late);
      stamp_early = tick_early;
      stamp_late = tick_late;
    endfunction
  endclass

  // Receive map entry
  class rx_map_entry;
    bit [5:0]  channel_mask;
    bit        enable;
    bit [31:0] latency_ns;

    function bit [127:0] entry();
      bit [127:0] value = '0;
      value[5:0] = channel_mask;
      value[8] = enable;
      value[63:32] = latency_ns;
      return value;
    endfunction
  endclass

  // Buffer admission per account, for the accounts the receive path uses
  class rx_buffer;
    int reservation[NUM_ACCOUNTS];
    int reserved_usage[NUM_ACCOUNTS];
    int shared_usage[NUM_ACCOUNTS];
    int free_cells = NUM_CELLS;
    int alpha_shift;

    function int free_shared();
      int unused = 0;
      foreach (reservation[a]) if (reservation[a] > reserved_usage[a]) unused += reservation[a] - reserved_usage[a];
      return free_cells - unused;
    endfunction

    function int threshold();
      int pool = free_shared();
      if (pool <= 0) return 0;
      return (alpha_shift >= 0) ? (pool << alpha_shift) : (pool >> -alpha_shift);
    endfunction

    // Returns 1 for a reserved cell, 2 for a shared cell, 0 for a refusal
    function int allocate(int account);
      if (free_cells == 0) return 0;
      if (reserved_usage[account] < reservation[account]) begin
        reserved_usage[account]++;
        free_cells--;
        return 1;
      end
      if (shared_usage[account] < threshold()) begin
        shared_usage[account]++;
        free_cells--;
        return 2;
      end
      return 0;
    endfunction

    function void release_cell(int account, int kind);
      if (kind == 1) reserved_usage[account]--;
      else if (kind == 2) shared_usage[account]--;
      free_cells++;
    endfunction

    // Cells of one frame; returns 0 and frees what it got when one is refused
    function bit allocate_frame(int account, int cells, ref int kinds[$]);
      kinds.delete();
      for (int i = 0; i < cells; i++) begin
        int kind = allocate(account);
        if (kind == 0) begin
          release_frame(account, kinds);
          return 1'b0;
        end
        kinds.push_back(kind);
      end
      return 1'b1;
    endfunction

    function void release_frame(int account, ref int kinds[$]);
      foreach (kinds[i]) release_cell(account, kinds[i]);
      kinds.delete();
    endfunction
  endclass

  // Ethernet frame as the block received it at a MAC client interface
  class rx_received;
    int           port;
    int           lane;
    byte unsigned data[$];
    bit           mac_error;
    longint       first_ns;
    longint       end_ns;
    longint       end_clock;
    longint       monotonic_ns;

    // Parsed header
    bit [47:0]    destination;
    bit           vlan_tagged;
    bit [11:0]    vid;
    bit           rtag;
    bit [15:0]    sequence_number;
    bit [15:0]    ethertype;
    int           header_length;

    function bit parse();
      int at;
      if (data.size() < 14) return 1'b0;
      destination = {data[0], data[1], data[2], data[3], data[4], data[5]};
      vlan_tagged = ({data[12], data[13]} == TPID_VLAN);
      at = 12;
      vid = '0;
      header_length = 14;
      if (vlan_tagged) begin
        if (data.size() < 18) return 1'b0;
        vid = {data[14][3:0], data[15]};
        at = 16;
        header_length += 4;
      end
      ethertype = {data[at], data[at+1]};
      rtag = (ethertype == ETHERTYPE_RTAG);
      sequence_number = '0;
      if (rtag) begin
        header_length += 6;
        if (data.size() < header_length) return 1'b0;
        sequence_number = {data[at+4], data[at+5]};
        ethertype = {data[at+6], data[at+7]};
      end
      return data.size() >= header_length;
    endfunction
  endclass

  // How a copy came out of a step that met it on its way to CAN egress
  typedef enum int {
    STEP_NOT_MET = 0,
    STEP_ADDED = 1,
    STEP_NOT_ADDED = 2,
    STEP_EITHER = 3
  } step_taken_e;

  // One frame held by CAN egress
  class rx_tx_entry;
    int           channel;
    int           stream;
    bit [28:0]    id;
    bit           ide;
    bit           fdf;
    bit           brs;
    bit           esi;
    bit [3:0]     dlc;
    byte unsigned data[$];
    bit [29:0]    key;
    bit [31:0]    own_launch;
    bit [31:0]    launch;
    bit           eligible;
    bit           late;
    longint       certain_ns;
    longint       eligible_clock = -1;
    int           serial;
    int           cell_kinds[$];
    int           offers;
    bit           local_forward;
    longint       offer_ns = -1;
    longint       idle_ns = -1;

    // A step that met the copy before it surely reached CAN egress may have been added or not: launch then
    // holds the stepped time and other_launch the unstepped one until the handover shows which was taken
    bit           step_open;
    bit [31:0]    other_launch;
    bit           possible;
    longint       possible_clock = -1;
    step_taken_e  step_taken = STEP_NOT_MET;

    function string describe();
      return $sformatf("ch%0d #%0d id 0x%0h%s %s dlc %0d launch %0d", channel, serial, id, ide ? "x" : "",
                       fdf ? "fd" : "classic", dlc, launch);
    endfunction

    function int words();
      return (dlc_length(fdf, dlc) + 3) / 4;
    endfunction

    function bit [31:0] word(int index);
      bit [31:0] value = '0;
      for (int lane = 0; lane < 4; lane++) begin
        int k = 4 * index + lane;
        if (k < data.size()) value[8*lane+:8] = data[k];
      end
      return value;
    endfunction
  endclass

  // Transmit handover pins of one channel, sampled at a clock edge
  typedef struct {
    bit        valid;
    bit        ready;
    bit        first;
    bit        last;
    bit [31:0] data;
    bit [28:0] id;
    bit        ide;
    bit        fdf;
    bit        brs;
    bit        esi;
    bit [3:0]  dlc;
    bit [3:0]  tag;
    bit        status_valid;
    bit [3:0]  status_tag;
    bit        status_done;
    bit        abort_request;
  } rx_can_pins_t;

  // Handover state of one channel
  typedef enum int {
    HANDOVER_IDLE = 0,
    HANDOVER_OFFERED = 1,
    HANDOVER_PAYLOAD = 2,
    HANDOVER_WAITING = 3
  } handover_e;

  // Receive path of the block: Ethernet ingress verdicts, FRER recovery, unpacker, CAN egress
  class rx_model;
    rx_counters    counters;
    rx_port        ports[NUM_PORTS];
    rx_frer_stream frer[NUM_STREAMS];
    rx_map_entry   map[NUM_STREAMS];
    rx_buffer      buffer;

    // Unpacker and CAN egress registers
    longint        containers_passed;
    longint        containers_discarded;
    longint        copies_queued;
    longint        copies_refused;
    longint        late_count;
    int            backlog_cap[NUM_CAN];
    bit [5:0]      channel_enable;
    longint        enabled_since[NUM_CAN];

    // CAN egress store and handover per channel
    rx_tx_entry    store[NUM_CAN][$];
    handover_e     state[NUM_CAN];
    rx_tx_entry    current[NUM_CAN];
    int            words_left[NUM_CAN];
    int            word_index[NUM_CAN];
    bit [3:0]      next_tag[NUM_CAN];
    longint        idle_since[NUM_CAN];
    longint        idle_since_ns[NUM_CAN];
    longint        lower_since[NUM_CAN];
    bit            abort_previous[NUM_CAN];
    longint        clock;
    bit [31:0]     time_now;
    bit [31:0]     time_previous;
    bit            time_started;
    bit            operational;
    longint        now_previous;

    // Results and what the tests look at
    int            errors;
    int            ambiguous;
    int            serial;
    rx_tx_entry    delivered[NUM_CAN][$];
    rx_tx_entry    unpacked[int][$];
    rx_received    to_host[$];
    int            offers_timed;
    int            aborts_seen[NUM_CAN];
    int            frer_verdicts[3];
    int            verbose = 1;

    function new();
      reset();
    endfunction

    // A reset of the block clears every table, counter, queue and tag
    function void reset();
      counters = new();
      foreach (ports[p]) ports[p] = new();
      foreach (frer[s]) frer[s] = new();
      foreach (map[s]) map[s] = new();
      buffer = new();
      to_host.delete();
      containers_passed = 0;
      containers_discarded = 0;
      copies_queued = 0;
      copies_refused = 0;
      late_count = 0;
      channel_enable = 6'h3F;
      foreach (backlog_cap[c]) backlog_cap[c] = 64;
      foreach (enabled_since[c]) enabled_since[c] = clock;
      foreach (store[c]) begin
        store[c].delete();
        state[c] = HANDOVER_IDLE;
        current[c] = null;
        next_tag[c] = '0;
        idle_since[c] = clock;
        idle_since_ns[c] = 0;
        lower_since[c] = -1;
        abort_previous[c] = 1'b0;
      end
      time_started = 1'b0;
      operational = 1'b0;
    endfunction

    function void error(string what);
      errors++;
      $display("ERROR rx_model: %s at %0t", what, $realtime);
    endfunction

    // Stimulus that leaves the outcome open, such as a launch time inside the entry window
    function void unsure(string what);
      ambiguous++;
      $display("ERROR rx_model: stimulus leaves the outcome open: %s at %0t", what, $realtime);
    endfunction

    function void note(string what);
      if (verbose > 0) $display("rx_model: %s", what);
    endfunction

    // Configuration, mirrored from what the test writes into the block
    function void identify(int port, bit [47:0] destination, bit [11:0] vid, int stream);
      ports[port].handle[stream_key(destination, vid)] = stream;
    endfunction

    function void set_filter(int port, int stream, rx_filter entry);
      ports[port].filter[stream] = entry;
    endfunction

    function void set_meter(int port, int index, rx_meter entry, bit [31:0] now_ns);
      entry.fill(now_ns);
      ports[port].meter[index] = entry;
    endfunction

    function void set_frer(int stream, bit enable, int length, longint timeout);
      frer[stream].enable = enable;
      frer[stream].length = length;
      frer[stream].timeout = timeout;
      frer[stream].recovery_reset();
      counters.add(SET_STREAM, stream, STAT_FRER_RESETS);
    endfunction

    // CAN egress CONTROL: a disabled channel starts no handover
    function void set_channel_enable(bit [5:0] mask);
      for (int c = 0; c < NUM_CAN; c++) if (mask[c] && !channel_enable[c]) enabled_since[c] = clock;
      channel_enable = mask;
    endfunction

    function void set_map(int stream, bit [5:0] mask, bit enable, bit [31:0] latency_ns);
      map[stream].channel_mask = mask;
      map[stream].enable = enable;
      map[stream].latency_ns = latency_ns;
    endfunction

    // Ethernet ingress: the verdict of one frame, then recovery and the unpacker
    function void receive(rx_received frame);
      rx_port tables = ports[frame.port];
      bit parsed = frame.parse();
      int stream = -1;
      int reason = DROP_NONE;
      bit host_frame = 1'b0;
      bit [63:0] key;
      int cells = cells_of(frame.data.size());
      int cell_kinds[$];
      int account;
      rx_filter filter;

      counters.add(SET_PORT, frame.port, STAT_FRAMES_IN);
      if (parsed) begin
        key = stream_key(frame.destination, frame.vid);
        if (tables.handle.exists(key)) stream = tables.handle[key];
      end

      // Steps 2 to 5
      if (frame.mac_error) reason = DROP_MAC_ERROR;
      else if (!parsed || frame.data.size() > MAX_FRAME_BYTES) reason = DROP_LENGTH;
      else if (frame.ethertype == ETHERTYPE_PTP || (stream < 0 && tables.unmatched_to_host)) host_frame = 1'b1;
      else if (stream < 0) reason = DROP_FILTERED;
      if (host_frame) begin
        account = ACCOUNT_PORT_TO_HOST;
        if (!buffer.allocate_frame(account, cells, cell_kinds)) begin
          drop(frame, -1, DROP_NO_BUFFER);
          return;
        end
        buffer.release_frame(account, cell_kinds);
        send_to_host(frame);
        return;
      end
      if (reason != DROP_NONE) begin
        drop(frame, -1, reason);
        return;
      end

      // Steps 6 to 10 for a known stream
      filter = tables.filter[stream];
      account = filter.container ? stream : ACCOUNT_PORT_TO_HOST;
      if (!buffer.allocate_frame(account, cells, cell_kinds)) reason = DROP_NO_BUFFER;
      if (!filter.enable) begin
        reason = DROP_FILTERED;
      end else if (frame.data.size() > filter.max_sdu) begin
        reason = DROP_LENGTH;
      end else if (filter.gate_mode == 1 || filter.sticky_closed) begin
        reason = DROP_GATE_CLOSED;
        if (filter.sticky_enable) filter.sticky_closed = 1'b1;
      end else if (filter.gate_mode == 2) begin
        unsure("stream gate following a traffic class is not modelled");
      end
      if (reason inside {DROP_NONE, DROP_NO_BUFFER} && filter.enable && filter.meter_enable) begin
        int color = tables.meter[filter.meter].color(frame.data.size(), 32'(frame.monotonic_ns + 30));
        if (color == 1) counters.add(SET_STREAM, stream, STAT_METER_YELLOW);
        if (color == 2) reason = DROP_METER_RED;
      end
      if (reason != DROP_NONE) begin
        if (cell_kinds.size() > 0) buffer.release_frame(account, cell_kinds);
        drop(frame, stream, reason);
        return;
      end

      // Step 11, recovery
      begin
        frer_verdict_e verdict = recover(stream, frame);
        frer_verdicts[int'(verdict)]++;
        if (verdict != FRER_PASS) begin
          buffer.release_frame(account, cell_kinds);
          drop(frame, stream, DROP_FRER_DISCARD);
          return;
        end
      end

      // Step 12 and the unpacker
      if (!filter.container) begin
        buffer.release_frame(account, cell_kinds);
        send_to_host(frame);
        return;
      end
      unpack(frame, stream);
      buffer.release_frame(account, cell_kinds);
    endfunction

    // A host frame goes out on host_out in the order it reached the host port, per port and context
    function void send_to_host(rx_received frame);
      to_host.push_back(frame);
      if (verbose > 1) note($sformatf("port %0d frame of %0d bytes sent to the host", frame.port, frame.data.size()));
    endfunction

    function void drop(rx_received frame, int stream, int reason);
      counters.add(SET_PORT, frame.port, reason);
      if (stream >= 0) counters.add(SET_STREAM, stream, reason);
      if (verbose > 1) note($sformatf("port %0d frame of %0d bytes dropped, reason %0d", frame.port, frame.data.size(), reason));
    endfunction

    // Vector recovery, with the reset timeout applied first
    function frer_verdict_e recover(int stream, rx_received frame);
      rx_frer_stream entry = frer[stream];
      bit [21:0] tick_early = 22'((frame.monotonic_ns) >> 10);
      bit [21:0] tick_late = 22'((frame.monotonic_ns + 150) >> 10);
      int length = entry.length;
      int delta;
      bit open;
      bit expiry;
      if (!entry.enable) return FRER_PASS;
      expiry = entry.expired(tick_early, tick_late, open);
      if (open) begin
        unsure($sformatf("stream %0d frame %0d meets the reset timeout within a few clocks", stream,
                         frame.sequence_number));
      end
      if (expiry) begin
        entry.recovery_reset();
        counters.add(SET_STREAM, stream, STAT_FRER_RESETS);
      end
      if (!frame.rtag) begin
        counters.add(SET_STREAM, stream, STAT_FRER_TAGLESS);
        return FRER_PASS;
      end
      if (entry.take_any) begin
        entry.take_any = 1'b0;
        entry.recovery = frame.sequence_number;
        entry.history = 32'h1;
        entry.set_stamp(tick_early, tick_late);
        counters.add(SET_STREAM, stream, STAT_FRER_PASSED);
        return FRER_PASS;
      end
      delta = int'($signed(16'(frame.sequence_number - entry.recovery)));
      if (delta >= length || delta <= -length) begin
        counters.add(SET_STREAM, stream, STAT_FRER_ROGUE);
        return FRER_ROGUE;
      end
      if (delta <= 0) begin
        if (entry.history[-delta]) begin
          counters.add(SET_STREAM, stream, STAT_FRER_DISCARDED);
          return FRER_DISCARD;
        end
        entry.history[-delta] = 1'b1;
        entry.set_stamp(tick_early, tick_late);
        counters.add(SET_STREAM, stream, STAT_FRER_PASSED);
        counters.add(SET_STREAM, stream, STAT_FRER_OUT_OF_ORDER);
        return FRER_PASS;
      end
      for (int k = length - delta; k < length; k++) begin
        if (!entry.history[k]) counters.add(SET_STREAM, stream, STAT_FRER_LOST);
      end
      entry.history = entry.history << delta;
      entry.history[0] = 1'b1;
      if (length < 32) entry.history &= (32'h1 << length) - 32'h1;
      entry.recovery = frame.sequence_number;
      entry.set_stamp(tick_early, tick_late);
      counters.add(SET_STREAM, stream, STAT_FRER_PASSED);
      if (delta != 1) counters.add(SET_STREAM, stream, STAT_FRER_OUT_OF_ORDER);
      return FRER_PASS;
    endfunction

    // Walker resets of streams that expired long enough before a counter check
    function void settle_timeouts(longint monotonic_ns);
      bit [21:0] tick = 22'(monotonic_ns >> 10);
      bit [21:0] walked = 22'((monotonic_ns - 3 * 2048 * CLOCK_NS) >> 10);
      foreach (frer[s]) begin
        bit open;
        if (frer[s].expired(walked, walked, open) && !open) begin
          frer[s].recovery_reset();
          counters.add(SET_STREAM, s, STAT_FRER_RESETS);
        end else if (frer[s].expired(walked, tick, open)) begin
          unsure($sformatf("stream %0d expired too recently for the walker to have visited it", s));
        end
      end
    endfunction

    // First pass of the unpacker: the drop reason, 0 for a good container
    function int check_container(const ref byte_queue_t data, output int records);
      int length = data.size();
      int record_bytes;
      int position = 0;
      records = 0;
      if (length < CONTAINER_HEADER_BYTES) return -1;
      if (data[24] != CONTAINER_VERSION) return DROP_BAD_VERSION;
      record_bytes = {data[28], data[29]};
      if (record_bytes > MAX_RECORD_BYTES || record_bytes % 4 != 0) return DROP_BAD_LENGTH;
      if (!(length == CONTAINER_HEADER_BYTES + record_bytes
            || (CONTAINER_HEADER_BYTES + record_bytes < MIN_FRAME_BYTES && length == MIN_FRAME_BYTES))) begin
        return DROP_BAD_LENGTH;
      end
      while (position < record_bytes) begin
        int at = CONTAINER_HEADER_BYTES + position;
        int n = data[at];
        if (n > record_bytes - position) return DROP_TRUNCATED;
        if (n != record_length_of(data[at+1][3], data[at+2][7:4])) return DROP_BAD_DLC;
        records++;
        position += n;
      end
      if (records != data[27]) return DROP_BAD_COUNT;
      return DROP_NONE;
    endfunction

    // Unpacker: checks, then one copy per record and destination channel
    function void unpack(rx_received frame, int stream);
      int records;
      int reason = check_container(frame.data, records);
      rx_map_entry entry = map[stream];
      bit [31:0] container_time = {frame.data[36], frame.data[37], frame.data[38], frame.data[39]};
      int position = CONTAINER_HEADER_BYTES;
      int record_bytes;
      longint window_ns;
      if (reason < 0) begin
        unsure($sformatf("container of %0d bytes, shorter than its header", frame.data.size()));
        return;
      end
      if (reason != DROP_NONE) begin
        containers_discarded++;
        counters.add(SET_STREAM, stream, reason);
        counters.add(SET_PORT, frame.port, reason);
        note($sformatf("port %0d container %0d of stream %0d discarded, reason %0d", frame.port,
                       frame.sequence_number, stream, reason));
        return;
      end
      containers_passed++;
      counters.add(SET_STREAM, stream, STAT_FRAMES_IN);
      counters.add(SET_PORT, frame.port, STAT_FRAMES_IN);
      record_bytes = {frame.data[28], frame.data[29]};
      if (!entry.enable || entry.channel_mask == 0 || record_bytes == 0) return;
      window_ns = ENTRY_WINDOW_NS + ENTRY_WINDOW_PER_RECORD_NS * records;
      for (int r = 0; r < records; r++) begin
        int n = frame.data[position];
        for (int c = 0; c < NUM_CAN; c++) begin
          rx_tx_entry copy;
          if (!entry.channel_mask[c]) continue;
          copy = new();
          copy.channel = c;
          copy.stream = stream;
          copy.ide = frame.data[position+1][4];
          copy.fdf = frame.data[position+1][3];
          copy.brs = frame.data[position+1][2];
          copy.esi = frame.data[position+1][1];
          copy.dlc = frame.data[position+2][7:4];
          copy.id = 29'({frame.data[position+4], frame.data[position+5], frame.data[position+6],
                         frame.data[position+7]});
          for (int k = 0; k < dlc_length(copy.fdf, copy.dlc); k++) copy.data.push_back(frame.data[position+12+k]);
          copy.own_launch = container_time + entry.latency_ns;
          unpacked[stream].push_back(copy);
          if (!buffer.allocate_frame(stream, cells_of(n), copy.cell_kinds)) begin
            copies_refused++;
            counters.add(SET_STREAM, stream, DROP_NO_BUFFER);
            counters.add(SET_CHANNEL, c, DROP_NO_BUFFER);
            continue;
          end
          copies_queued++;
          enqueue(copy, frame.end_ns, window_ns);
        end
        position += n;
      end
    endfunction

    // A local forward from CAN ingress takes its launch time when it reaches CAN egress, at most window_ns
    // after its handover, and is never late
    function void forward_local(ref_frame frame, int c, longint window_ns);
      rx_tx_entry copy = new();
      copy.channel = c;
      copy.stream = ACCOUNT_LOCAL_FORWARD + c;
      copy.local_forward = 1'b1;
      copy.id = frame.ide ? frame.id : {18'b0, frame.id[10:0]};
      copy.ide = frame.ide;
      copy.fdf = frame.fdf;
      copy.brs = frame.brs;
      copy.esi = frame.esi;
      copy.dlc = frame.dlc;
      copy.data = frame.data;
      copy.own_launch = 32'(frame.handover_ns);
      if (!buffer.allocate_frame(copy.stream, cells_of(frame.record_length()), copy.cell_kinds)) begin
        unsure($sformatf("local forward %s for channel %0d meets a full account", frame.describe(), c));
        return;
      end
      enqueue(copy, frame.handover_ns, window_ns);
    endfunction

    // CAN egress intake of one copy
    function void enqueue(rx_tx_entry copy, longint arrival_ns, longint window_ns);
      int c = copy.channel;
      bit [31:0] arrival = 32'(arrival_ns);
      bit [31:0] settled = 32'(arrival_ns + window_ns);
      copy.key = order_key(copy.ide, copy.id);
      copy.serial = serial++;
      copy.certain_ns = arrival_ns + window_ns;
      if (store[c].size() >= backlog_cap[c]) begin
        counters.add(SET_CHANNEL, c, DROP_TX_QUEUE_FULL);
        buffer.release_frame(copy.stream, copy.cell_kinds);
        note($sformatf("%s dropped, transmit queue full", copy.describe()));
        return;
      end
      if (copy.local_forward) begin
        copy.late = 1'b0;
      end else if (time_reached(arrival, copy.own_launch)) begin
        copy.late = 1'b1;
      end else if (time_reached(settled, copy.own_launch)) begin
        unsure($sformatf("launch time %0d of %s falls within the entry window", copy.own_launch, copy.describe()));
      end
      if (copy.late) begin
        late_count++;
        counters.add(SET_CHANNEL, c, STAT_LATE);
      end
      copy.launch = copy.own_launch;
      for (int i = store[c].size() - 1; i >= 0; i--) begin
        if (store[c][i].key == copy.key) begin
          if (!time_reached(copy.launch, store[c][i].launch)) copy.launch = store[c][i].launch;
          break;
        end
      end
      store[c].push_back(copy);
    endfunction

    // A launch reached in the previous clock's time makes a copy eligible; for a copy with two launches, the
    // first one makes it possible and the second one eligible
    function void reach_launch(rx_tx_entry entry);
      bit reached;
      bit other;
      if (entry.eligible) return;
      reached = time_reached(time_now, entry.launch);
      other = entry.step_open && time_reached(time_now, entry.other_launch);
      if ((reached || other) && entry.step_open && !entry.possible) begin
        entry.possible = 1'b1;
        entry.possible_clock = clock;
      end
      if (reached && (!entry.step_open || other)) begin
        entry.eligible = 1'b1;
        entry.eligible_clock = clock;
        if (entry.step_open) entry.possible = 1'b0;
      end
    endfunction

    // The handover shows that a copy with two launches took the earlier one
    function void take_earlier(rx_tx_entry entry);
      bit stepped_first = $signed(entry.launch - entry.other_launch) < 0;
      entry.step_taken = stepped_first ? STEP_ADDED : STEP_NOT_ADDED;
      if (entry.step_taken == STEP_NOT_ADDED) entry.launch = entry.other_launch;
      entry.step_open = 1'b0;
      entry.possible = 1'b0;
      entry.eligible = 1'b1;
      entry.eligible_clock = entry.possible_clock;
    endfunction

    // The handover shows that a copy with two launches did not take the earlier one
    function void take_later(rx_tx_entry entry);
      bit stepped_first = $signed(entry.launch - entry.other_launch) < 0;
      entry.step_taken = stepped_first ? STEP_NOT_ADDED : STEP_ADDED;
      if (entry.step_taken == STEP_NOT_ADDED) entry.launch = entry.other_launch;
      entry.step_open = 1'b0;
      entry.possible = 1'b0;
    endfunction

    // Lowest eligible entry in ID order and arrival order; certain_only skips entries that may not have
    // reached the block yet
    function rx_tx_entry first_eligible(int c, bit certain_only, longint now_ns, rx_tx_entry except = null);
      rx_tx_entry best;
      foreach (store[c][i]) begin
        rx_tx_entry entry = store[c][i];
        if (entry == except || !(entry.eligible || (!certain_only && entry.possible))) continue;
        if (certain_only && now_ns < entry.certain_ns) continue;
        if (best == null || entry.key < best.key) best = entry;
      end
      return best;
    endfunction

    // One clock of the time output and the transmit pins of every channel
    function void clock_edge(bit [31:0] time_sample, longint now_ns, rx_can_pins_t pins[NUM_CAN]);
      clock++;

      // Eligibility from the previous clock's time, then a step moves the launch of frames not yet eligible
      if (time_started) begin
        bit [31:0] jump = time_sample - time_now;
        foreach (store[c]) foreach (store[c][i]) reach_launch(store[c][i]);
        if (jump != 32'(CLOCK_NS)) begin
          bit [31:0] offset = jump - 32'(CLOCK_NS);
          int opened = 0;
          note($sformatf("time step of %0d ns seen", $signed(offset)));
          foreach (store[c]) begin
            foreach (store[c][i]) begin
              rx_tx_entry entry = store[c][i];
              if (entry.eligible) continue;

              // A copy that may still be in the unpacker or the cell fabric takes the step or not
              if (!entry.step_open && now_previous < entry.certain_ns) begin
                entry.step_open = 1'b1;
                entry.other_launch = entry.launch;
                entry.step_taken = STEP_EITHER;
                entry.certain_ns += $signed(offset);
                opened++;
              end else if (entry.step_open) begin
                entry.other_launch += offset;
              end
              entry.launch += offset;
            end
          end
          if (opened > 0) note($sformatf("%0d copies may or may not carry the step", opened));
        end
      end
      now_previous = now_ns;
      time_previous = time_now;
      time_now = time_sample;
      time_started = 1'b1;
      if (!operational) return;
      for (int c = 0; c < NUM_CAN; c++) channel_edge(c, pins[c], now_ns);
    endfunction

    function void channel_edge(int c, rx_can_pins_t pin, longint now_ns);
      rx_tx_entry sitting = current[c];

      // Status
      if (pin.status_valid) begin
        if (sitting != null && state[c] == HANDOVER_WAITING && pin.status_tag == next_tag[c] - 4'd1) begin
          if (pin.status_done) begin
            counters.add(SET_CHANNEL, c, STAT_FRAMES_OUT);
            foreach (store[c][i]) if (store[c][i] == sitting) begin
              store[c].delete(i);
              break;
            end
            buffer.release_frame(sitting.stream, sitting.cell_kinds);
            delivered[c].push_back(sitting);
            if (verbose > 1) note($sformatf("%s sent", sitting.describe()));
          end else begin
            counters.add(SET_CHANNEL, c, STAT_ABORTS);
            aborts_seen[c]++;
            note($sformatf("%s aborted, it competes again", sitting.describe()));
          end
          current[c] = null;
          state[c] = HANDOVER_IDLE;
          idle_since[c] = clock;
          idle_since_ns[c] = now_ns;
          lower_since[c] = -1;
        end else begin
          counters.add(SET_CHANNEL, c, STAT_STALE_STATUS);
          note($sformatf("channel %0d status with tag %0d ignored as stale", c, pin.status_tag));
        end
      end

      // Abort request while a frame sits in the controller
      if (state[c] == HANDOVER_PAYLOAD || state[c] == HANDOVER_WAITING) begin
        rx_tx_entry lower = first_eligible(c, 1'b1, now_ns, sitting);
        bit due = (lower != null && lower.key < sitting.key);
        rx_tx_entry maybe = first_eligible(c, 1'b0, now_ns, sitting);
        bit possible = (maybe != null && maybe.key < sitting.key);
        if (due && lower_since[c] < 0) lower_since[c] = clock;
        if (pin.abort_request && !possible && !abort_previous[c]) begin
          error($sformatf("channel %0d raises abort_request for %s with no lower ID eligible", c, sitting.describe()));
        end
        if (!pin.abort_request && due && clock - lower_since[c] > 2) begin
          error($sformatf("channel %0d has %s eligible below %s in the controller for %0d clocks without abort_request",
                          c, lower.describe(), sitting.describe(), clock - lower_since[c]));
          lower_since[c] = clock;
        end
      end else if (pin.abort_request && (!abort_previous[c] || clock > idle_since[c] + 2)) begin
        error($sformatf("channel %0d drives abort_request with no frame in the controller", c));
      end
      abort_previous[c] = pin.abort_request;

      // Copies only possible on a channel idle for 16 clocks since then did not take their earlier launch
      if (state[c] == HANDOVER_IDLE && channel_enable[c] && !(pin.valid && pin.first)
          && clock > idle_since[c] + 16 && clock > enabled_since[c] + 16) begin
        foreach (store[c][i]) begin
          rx_tx_entry entry = store[c][i];
          if (entry.possible && !entry.eligible && clock > entry.possible_clock + 16 && now_ns > entry.certain_ns) begin
            take_later(entry);
          end
        end
      end

      // Header offered
      if (pin.valid && pin.first && state[c] == HANDOVER_IDLE && !channel_enable[c]) begin
        error($sformatf("channel %0d starts a handover while disabled", c));
      end
      if (pin.valid && pin.first && state[c] == HANDOVER_IDLE) begin
        rx_tx_entry want = first_eligible(c, 1'b1, now_ns);
        rx_tx_entry got;
        foreach (store[c][i]) begin
          rx_tx_entry entry = store[c][i];
          if (!(entry.eligible || entry.possible) || entry.id != pin.id || entry.ide != pin.ide) continue;
          if (got == null || entry.serial < got.serial) got = entry;
        end

        // Copies that were only possible and lie below the offered one in ID order did not take their earlier
        // launch, because the block offers the lowest eligible ID
        if (got != null) begin
          foreach (store[c][i]) begin
            rx_tx_entry entry = store[c][i];
            if (entry != got && entry.possible && !entry.eligible && entry.key < got.key) take_later(entry);
          end
          if (got.possible && !got.eligible) take_earlier(got);
        end
        if (got == null) begin
          error($sformatf("channel %0d offers id 0x%0h%s, which no eligible frame has", c, pin.id, pin.ide ? "x" : ""));
        end else if (want != null && want != got && !(got.key < want.key)) begin
          error($sformatf("channel %0d offers %s while %s comes first in ID order", c, got.describe(), want.describe()));
        end else if (want != null && want != got && got.key == want.key) begin
          error($sformatf("channel %0d offers %s ahead of %s with the same ID", c, got.describe(), want.describe()));
        end
        if (got != null) begin
          if (got.fdf != pin.fdf || got.brs != pin.brs || got.esi != pin.esi || got.dlc != pin.dlc) begin
            error($sformatf("channel %0d header of %s has flags %b%b%b dlc %0d", c, got.describe(), pin.fdf, pin.brs,
                            pin.esi, pin.dlc));
          end
          check_offer_time(c, got, now_ns);
          if (got.offers == 0) begin
            got.offer_ns = now_ns;
            got.idle_ns = idle_since_ns[c];
          end
          got.offers++;
          current[c] = got;
          state[c] = HANDOVER_OFFERED;
          words_left[c] = got.words();
          word_index[c] = 0;
        end
      end

      // Beats taken by the controller
      if (pin.valid && pin.ready && current[c] != null) begin
        rx_tx_entry entry = current[c];
        if (state[c] == HANDOVER_OFFERED) begin
          if (!pin.first) error($sformatf("channel %0d first beat of %s without can_tx_first", c, entry.describe()));
          if (pin.tag != next_tag[c]) error($sformatf("channel %0d tag %0d, expected %0d", c, pin.tag, next_tag[c]));
          next_tag[c]++;
          if (pin.last != (words_left[c] == 0)) error($sformatf("channel %0d last flag of %s header beat is %0d", c,
                                                                  entry.describe(), pin.last));
          state[c] = (words_left[c] == 0 || pin.last) ? HANDOVER_WAITING : HANDOVER_PAYLOAD;
        end else if (state[c] == HANDOVER_PAYLOAD) begin
          if (pin.first) error($sformatf("channel %0d header beat inside the payload of %s", c, entry.describe()));
          if (pin.data != entry.word(word_index[c])) begin
            error($sformatf("channel %0d payload word %0d of %s is 0x%08h, expected 0x%08h", c, word_index[c],
                            entry.describe(), pin.data, entry.word(word_index[c])));
          end
          word_index[c]++;
          words_left[c]--;
          if (pin.last != (words_left[c] == 0)) error($sformatf("channel %0d last flag at word %0d of %s", c,
                                                                  word_index[c], entry.describe()));
          if (words_left[c] == 0 || pin.last) state[c] = HANDOVER_WAITING;
        end
      end else if (pin.valid && current[c] == null && state[c] != HANDOVER_IDLE) begin
        error($sformatf("channel %0d drives a beat with no frame expected", c));
      end
    endfunction

    // A frame offered on an idle channel comes in the first clock of its eligibility
    function void check_offer_time(int c, rx_tx_entry entry, longint now_ns);
      longint ready_since = (idle_since[c] > enabled_since[c]) ? idle_since[c] : enabled_since[c];
      longint since = (entry.eligible_clock > ready_since) ? entry.eligible_clock : ready_since;

      // A local forward launches when it reaches CAN egress, which is known only to within its window
      if (entry.local_forward) begin
        if (entry.offers == 0 && clock > since + 16 && now_ns > entry.certain_ns + 16 * CLOCK_NS) begin
          error($sformatf("channel %0d offers local forward %s %0d ns after it reached CAN egress at the latest", c,
                          entry.describe(), now_ns - entry.certain_ns));
        end
        return;
      end

      // A late frame goes out at once: on an idle channel, by the end of its entry window
      if (entry.late) begin
        if (entry.offers == 0 && clock > ready_since + 16 && now_ns > entry.certain_ns + 100) begin
          error($sformatf("channel %0d offers late %s %0d ns after its container arrived", c, entry.describe(),
                          now_ns - entry.certain_ns + ENTRY_WINDOW_NS));
        end
        return;
      end
      if (entry.eligible_clock >= ready_since + 8 && entry.offers == 0) begin
        offers_timed++;
        if (clock != entry.eligible_clock) begin
          error($sformatf("channel %0d offers %s %0d clocks after it became eligible on an idle channel", c,
                          entry.describe(), clock - entry.eligible_clock));
        end
      end else if (clock > since + 16) begin
        error($sformatf("channel %0d offers %s %0d clocks after it could have", c, entry.describe(), clock - since));
      end
    endfunction

    // Frames still held at the end of a test
    function int held();
      int total = 0;
      foreach (store[c]) total += store[c].size();
      return total;
    endfunction
  endclass

endpackage
