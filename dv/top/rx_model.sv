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

  // CAN egress queue and backlog
  localparam int QUEUE_ENTRIES = 32;
  localparam int BACKLOG_LIMIT_RESET = 96;
  localparam longint LAUNCH_AHEAD_NS = 64'h7FFF_FFFF;
  localparam longint LAUNCH_BEHIND_NS = 64'h4000_0000;

  // Latest clocks of the backlog operations. A refill queues its frame REFILL_CLOCKS after the entry freed, and
  // the next one is ready REFILL_ROW_CLOCKS after it. A join and an exchange are counted from the end of an
  // operation that may be under way.
  localparam int REFILL_CLOCKS = 6;
  localparam int REFILL_ROW_CLOCKS = 16;
  localparam int JOIN_CLOCKS = 15;
  localparam int EXCHANGE_CLOCKS = 40;
  localparam int UNDER_WAY_CLOCKS = 40;

  // Clocks from the handover of a frame on an idle channel to its queue entry
  localparam int ENTRY_CLOCKS = 7;

  // An entry this close to its launch is never given back
  localparam int GIVE_BACK_MARGIN_NS = 256;

  // Clocks from a container's last beat to the end of its first pass, before the per-record and per-cell time
  localparam int FIRST_PASS_CLOCKS = 150;

  typedef enum int {
    FRER_PASS = 0,
    FRER_DISCARD = 1,
    FRER_ROGUE = 2
  } frer_verdict_e;

  // Wrap-safe test that now is at or after target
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

  // Wrap-safe order of launch times: a strictly before b
  function automatic bit launch_before(bit [31:0] a, bit [31:0] b);
    bit [31:0] difference = a - b;
    return difference[31];
  endfunction

  function automatic bit [31:0] later_launch(bit [31:0] a, bit [31:0] b);
    return launch_before(a, b) ? b : a;
  endfunction

  // Hash of a key over 16 groups, which tests use to spread their IDs
  function automatic bit [3:0] key_hash(bit [29:0] key);
    return key[3:0] ^ key[7:4] ^ key[11:8] ^ key[15:12] ^ key[19:16] ^ key[23:20] ^ key[27:24] ^ {2'b00, key[29:28]};
  endfunction

  // Counters by set, index and id
  class rx_counters;
    longint value[longint];
    longint unmapped;

    function longint key(int set, int index, int id);
      return (longint'(set) << 32) | (longint'(index) << 8) | longint'(id);
    endfunction

    // Counter map of the statistics unit. The stream set keeps the events, the drop reasons 3 to 7 and 9 to
    // 19, and the launch-range drop.
    function bit kept(int set, int index, int id);
      case (set)
        SET_STREAM: return index < 256 && ((id >= 32 && id <= 47) || (id >= 3 && id <= 7) || (id >= 9 && id <= 19)
                                           || id == DROP_LAUNCH_RANGE);
        SET_CHANNEL: return index < 6 && id < 64;
        SET_PORT: return index < 2 && id < 64;
        default: return 1'b0;
      endcase
    endfunction

    // Count an event, or add it to the unmapped events when it names no counter
    function void add(int set, int index, int id);
      longint k = key(set, index, id);
      if (!kept(set, index, id)) begin
        unmapped++;
        return;
      end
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

    // Take the cells of one frame, or return 0 and free those taken when one is refused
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

  // How the offer of a frame was timed
  typedef enum int {
    OFFER_UNTIMED = 0,
    OFFER_AT_LAUNCH = 1,
    OFFER_AFTER_STATUS = 2,
    OFFER_ON_ARRIVAL = 3
  } offer_timing_e;

  // Place of a held frame. A frame in a pool is one of several of one launch time whose queue entries the
  // backlog may have given to any of them.
  typedef enum int {
    PLACE_QUEUE = 0,
    PLACE_BACKLOG = 1,
    PLACE_POOL = 2
  } place_e;

  // Frames of one launch time and channel, of which a known number hold queue entries
  class rx_pool;
    bit [31:0] launch;
    int        slots;

    // Clock by which each slot's frame is surely queued, earliest first
    longint    ready[$];

    function void add(longint clock);
      ready.push_back(clock);
      ready.sort();
      slots++;
    endfunction

    // Drop the earliest slot, which is the one a frame offered or given back may have held
    function longint take();
      longint first = ready.pop_front();
      slots--;
      return first;
    endfunction

    function int settled(longint clock);
      int count = 0;
      foreach (ready[i]) if (ready[i] <= clock) count++;
      return count;
    endfunction
  endclass

  // One frame held by CAN egress, in its queue or its backlog
  class rx_tx_entry;
    int            channel;
    int            stream;
    int            container;
    bit [28:0]     id;
    bit            ide;
    bit            fdf;
    bit            brs;
    bit            esi;
    bit [3:0]      dlc;
    byte unsigned  data[$];
    bit [29:0]     key;
    int            serial;
    int            cell_kinds[$];
    bit            local_forward;
    bit            late;
    bit            held_over_step;

    // Launch times in the monotonic count
    bit [31:0]     own_launch;
    bit [31:0]     launch;

    // Queue, backlog or pool, and the clocks by which the frame has surely joined the backlog and entered the
    // queue
    place_e        place;
    bit            through_backlog;
    longint        joined_clock = -1;
    longint        queued_clock = -1;

    // Clocks of arrival (earliest and latest), eligibility, offer and status
    longint        arrival_clock;
    longint        certain_clock;
    bit            eligible;
    longint        eligible_clock = -1;
    int            offers;
    longint        offer_clock = -1;
    longint        expected_clock = -1;
    offer_timing_e timing;
    longint        done_clock = -1;
    longint        offer_ns = -1;
    longint        idle_ns = -1;

    function string describe();
      return $sformatf("ch%0d #%0d id 0x%0h%s %s dlc %0d launch %0d%s", channel, serial, id, ide ? "x" : "",
                       fdf ? "fd" : "classic", dlc, launch, local_forward ? " local" : "");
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
    int            backlog_limit[NUM_CAN];
    bit [5:0]      channel_enable;
    longint        enabled_since[NUM_CAN];
    longint        started_clock[NUM_CAN];
    rx_tx_entry    offer_on_hold[NUM_CAN];
    longint        offer_on_hold_ns[NUM_CAN];
    bit            offer_on_hold_first[NUM_CAN];

    // CAN egress queue, backlog and handover per channel. The backlog array holds the pools' frames too.
    rx_tx_entry    queue[NUM_CAN][$];
    rx_tx_entry    backlog[NUM_CAN][$];
    rx_pool        pools[NUM_CAN][$];
    bit            changed[NUM_CAN];
    int            tx_queue_full[NUM_CAN];

    // Latest clocks of the intake stage and of each channel's operations, the next refill and the last free
    longint        intake_free;
    longint        busy_until[NUM_CAN];
    longint        exchange_until[NUM_CAN];
    longint        refill_ready[NUM_CAN];
    longint        refill_until[NUM_CAN];
    longint        last_free[NUM_CAN];

    // Refills that may still be under way, and drops that a refill before the join would have avoided
    longint        refill_bounds[NUM_CAN][$];
    longint        drop_open[NUM_CAN][$];
    bit            idle_reported[NUM_CAN];
    handover_e     state[NUM_CAN];
    rx_tx_entry    current[NUM_CAN];
    int            words_left[NUM_CAN];
    int            word_index[NUM_CAN];
    bit [3:0]      next_tag[NUM_CAN];
    longint        idle_since[NUM_CAN];
    longint        idle_since_ns[NUM_CAN];
    longint        lower_since[NUM_CAN];
    bit            abort_previous[NUM_CAN];
    bit            abort_missed[NUM_CAN];
    longint        clock;
    bit [31:0]     time_now;
    bit [31:0]     monotonic_now;
    bit [31:0]     step_total;
    bit            time_started;
    bit            operational;
    longint        pass_pending_until;
    int            container_count;

    // Results and what the tests look at
    int            errors;
    int            ambiguous;
    int            serial;
    rx_tx_entry    delivered[NUM_CAN][$];
    rx_tx_entry    unpacked[int][$];
    rx_received    to_host[$];
    int            offers_timed;
    int            offers_at_launch;
    int            offers_after_status;
    int            offers_on_arrival;
    int            same_id_checked;
    int            queue_resyncs;
    int            given_back;
    int            backlog_entered;
    int            pools_formed;
    int            aborts_seen[NUM_CAN];
    int            frer_verdicts[3];
    int            verbose = 1;

    // Cases of the design review, counted for the cover points
    int            review_other_link_passed;
    int            review_duplicate_after_step;
    int            review_long_container_sent;
    int            review_given_back;
    int            review_limit_drop_beside_delivery;
    int            review_same_id_held;
    int            review_give_back_while_held;
    int            review_due_over_queue;
    int            review_local_on_arrival;
    int            review_launch_kept_over_step;
    int            lost_copy_port[bit [31:0]];
    bit            stepped_forward;
    int            container_copies[longint];
    int            container_sent[longint];
    bit [5:0]      limit_dropped[longint];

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
      foreach (backlog_limit[c]) backlog_limit[c] = BACKLOG_LIMIT_RESET;
      foreach (enabled_since[c]) begin
        enabled_since[c] = clock;
        started_clock[c] = -1;
        offer_on_hold[c] = null;
      end
      intake_free = clock;
      foreach (queue[c]) begin
        queue[c].delete();
        backlog[c].delete();
        pools[c].delete();
        refill_bounds[c].delete();
        drop_open[c].delete();
        changed[c] = 1'b0;
        busy_until[c] = clock;
        exchange_until[c] = clock;
        refill_ready[c] = clock;
        refill_until[c] = clock;
        last_free[c] = clock;
        idle_reported[c] = 1'b0;
        state[c] = HANDOVER_IDLE;
        current[c] = null;
        next_tag[c] = '0;
        idle_since[c] = clock;
        idle_since_ns[c] = 0;
        lower_since[c] = -1;
        abort_previous[c] = 1'b0;
        abort_missed[c] = 1'b0;
      end
      time_started = 1'b0;
      operational = 1'b0;
      pass_pending_until = -1;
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

    // CAN egress CONTROL write, called before the clock of its PREADY. The unit answers in the clock after it
    // takes the write and PREADY follows one clock later, so the new enables hold from the clock before PREADY,
    // which is the model's clock here. A header offered in that clock was held back for this call.
    function void control_written(bit [5:0] mask);
      for (int c = 0; c < NUM_CAN; c++) begin
        if (mask[c] && !channel_enable[c]) enabled_since[c] = clock;
        if (!mask[c] && channel_enable[c] && started_clock[c] == clock) begin
          error($sformatf("channel %0d starts a handover in the clock its disable takes effect", c));
        end
      end
      channel_enable = mask;
      note($sformatf("CAN egress channel enables 0x%02h from clock %0d", mask, clock));
      for (int c = 0; c < NUM_CAN; c++) begin
        if (offer_on_hold[c] != null && channel_enable[c]) begin
          check_offer_time(c, offer_on_hold[c], offer_on_hold_ns[c], offer_on_hold_first[c]);
          offer_on_hold[c] = null;
        end
      end
    endfunction

    // Report a header held back while its channel stayed disabled
    function void release_offers_on_hold();
      for (int c = 0; c < NUM_CAN; c++) begin
        if (offer_on_hold[c] != null) begin
          error($sformatf("channel %0d starts a handover of %s while disabled", c, offer_on_hold[c].describe()));
          offer_on_hold[c] = null;
        end
      end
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
        if (frame.rtag && reason inside {DROP_GATE_CLOSED, DROP_METER_RED, DROP_NO_BUFFER}) begin
          lost_copy_port[{16'(stream), frame.sequence_number}] = frame.port;
        end
        drop(frame, stream, reason);
        return;
      end

      // Step 11, recovery
      begin
        frer_verdict_e verdict = recover(stream, frame);
        bit [31:0] copy_key = {16'(stream), frame.sequence_number};
        frer_verdicts[int'(verdict)]++;

        // Count a duplicate that recovery still discards after a forward step
        if (verdict == FRER_DISCARD && stepped_forward) review_duplicate_after_step++;
        if (verdict != FRER_PASS) begin
          buffer.release_frame(account, cell_kinds);
          drop(frame, stream, DROP_FRER_DISCARD);
          return;
        end

        // Count a copy that passes after the other link's copy of its number was lost
        if (frame.rtag && lost_copy_port.exists(copy_key) && lost_copy_port[copy_key] != frame.port) begin
          review_other_link_passed++;
          lost_copy_port.delete(copy_key);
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
      longint container_time = 0;
      longint difference;
      int position = CONTAINER_HEADER_BYTES;
      int record_bytes;
      int cells = cells_of(frame.data.size());
      int copies = 0;
      bit late;
      bit [31:0] launch;
      longint window_clocks;
      if (reason < 0) begin
        unsure($sformatf("container of %0d bytes, shorter than its header", frame.data.size()));
        return;
      end
      for (int k = 32; k < 40; k++) container_time = (container_time << 8) | longint'(frame.data[k]);

      // Launch in the monotonic count, from the distance to the linear time at the first pass
      difference = container_time + longint'(entry.latency_ns) - frame.end_ns;
      if (reason == DROP_NONE && (difference > LAUNCH_AHEAD_NS || difference < -LAUNCH_BEHIND_NS)) begin
        reason = DROP_LAUNCH_RANGE;
      end
      note_first_pass(records, cells);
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
      late = (difference < 0);
      launch = 32'(frame.end_ns) - step_total + 32'(difference);
      window_clocks = (ENTRY_WINDOW_NS + ENTRY_WINDOW_PER_RECORD_NS * records) / CLOCK_NS;
      if (!late && difference < ENTRY_WINDOW_NS + ENTRY_WINDOW_PER_RECORD_NS * records) begin
        unsure($sformatf("launch of stream %0d container %0d is %0d ns after its last beat, inside the entry window",
                         stream, frame.sequence_number, difference));
      end
      container_count++;
      for (int r = 0; r < records; r++) begin
        int n = frame.data[position];
        for (int c = 0; c < NUM_CAN; c++) begin
          rx_tx_entry copy;
          if (!entry.channel_mask[c]) continue;
          copy = new();
          copy.channel = c;
          copy.stream = stream;
          copy.container = container_count;
          copy.ide = frame.data[position+1][4];
          copy.fdf = frame.data[position+1][3];
          copy.brs = frame.data[position+1][2];
          copy.esi = frame.data[position+1][1];
          copy.dlc = frame.data[position+2][7:4];
          copy.id = 29'({frame.data[position+4], frame.data[position+5], frame.data[position+6],
                         frame.data[position+7]});
          for (int k = 0; k < dlc_length(copy.fdf, copy.dlc); k++) copy.data.push_back(frame.data[position+12+k]);
          copy.own_launch = launch;
          copy.late = late;
          unpacked[stream].push_back(copy);
          if (!buffer.allocate_frame(stream, cells_of(n), copy.cell_kinds)) begin
            copies_refused++;
            counters.add(SET_STREAM, stream, DROP_NO_BUFFER);
            counters.add(SET_CHANNEL, c, DROP_NO_BUFFER);
            continue;
          end
          copies_queued++;
          copies++;
          container_copies[longint'(container_count) * NUM_CAN + c]++;
          enqueue(copy, window_clocks);
        end
        position += n;
      end
      note($sformatf("stream %0d container %0d: %0d copies launching %0d ns %s their container's last beat", stream,
                     frame.sequence_number, copies, late ? -difference : difference, late ? "before" : "after"));
    endfunction

    // The first pass of a container ends some time after its last beat, later when the unpacker is still busy
    // with the one before. A step until then may or may not be taken into the container's launch.
    function void note_first_pass(int records, int cells);
      longint start = (pass_pending_until > clock) ? pass_pending_until : clock;
      pass_pending_until = start + FIRST_PASS_CLOCKS + 2 * records + 6 * cells;
    endfunction

    // A test that has seen the unpacker in its second pass declares every first pass done
    function void first_passes_done();
      pass_pending_until = clock;
    endfunction

    // A local forward from CAN ingress is eligible when it reaches CAN egress, at most window_ns after its
    // handover, and is never late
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
      copy.own_launch = 32'(frame.handover_ns) - step_total;
      if (!buffer.allocate_frame(copy.stream, cells_of(frame.record_length()), copy.cell_kinds)) begin
        unsure($sformatf("local forward %s for channel %0d meets a full account", frame.describe(), c));
        return;
      end
      enqueue(copy, window_ns / CLOCK_NS);
    endfunction

    // Frames of a key: the latest queued, the first waiting in the backlog, and the latest held
    function rx_tx_entry last_queued(int c, bit [29:0] key);
      rx_tx_entry last;
      foreach (queue[c][i]) if (queue[c][i].key == key && (last == null || queue[c][i].serial > last.serial)) last = queue[c][i];
      return last;
    endfunction

    function rx_tx_entry first_waiting(int c, bit [29:0] key);
      rx_tx_entry first;
      foreach (backlog[c][i]) begin
        rx_tx_entry entry = backlog[c][i];
        if (entry.key != key || in_full_pool(c, entry)) continue;
        if (first == null || entry.serial < first.serial) first = entry;
      end
      return first;
    endfunction

    function rx_tx_entry last_held(int c, bit [29:0] key);
      rx_tx_entry last = last_queued(c, key);
      foreach (backlog[c][i]) if (backlog[c][i].key == key && (last == null || backlog[c][i].serial > last.serial)) last = backlog[c][i];
      return last;
    endfunction

    // Queue entries and backlog frames, with the slots of the pools counted as queued
    function int pool_slots(int c);
      int slots = 0;
      foreach (pools[c][p]) slots += pools[c][p].slots;
      return slots;
    endfunction

    function int queued_count(int c);
      return queue[c].size() + pool_slots(c);
    endfunction

    function int backlog_count(int c);
      return backlog[c].size() - pool_slots(c);
    endfunction

    // Keys with a frame that may wait in the backlog
    function int backlog_keys(int c);
      bit seen[bit [29:0]];
      foreach (backlog[c][i]) seen[backlog[c][i].key] = 1'b1;
      return seen.size();
    endfunction

    function rx_pool find_pool(int c, bit [31:0] launch);
      foreach (pools[c][p]) if (pools[c][p].launch == launch) return pools[c][p];
      return null;
    endfunction

    // A pool with a slot for each of its frames keeps them all in the queue, whichever keys they have
    function bit in_full_pool(int c, rx_tx_entry entry);
      rx_pool pool;
      rx_tx_entry members[$];
      if (entry.place != PLACE_POOL) return 1'b0;
      pool = find_pool(c, entry.launch);
      if (pool == null) return 1'b0;
      pool_members(c, pool, members);
      return members.size() <= pool.slots;
    endfunction

    function void pool_members(int c, rx_pool pool, ref rx_tx_entry members[$]);
      members.delete();
      foreach (backlog[c][i]) begin
        if (backlog[c][i].place == PLACE_POOL && backlog[c][i].launch == pool.launch) members.push_back(backlog[c][i]);
      end
    endfunction

    function rx_pool open_pool(int c, bit [31:0] launch);
      rx_pool pool = new();
      pool.launch = launch;
      pools[c].push_back(pool);
      pools_formed++;
      foreach (backlog[c][i]) if (backlog[c][i].launch == launch) backlog[c][i].place = PLACE_POOL;
      return pool;
    endfunction

    function void leave_backlog(int c, rx_tx_entry entry);
      foreach (backlog[c][i]) if (backlog[c][i] == entry) begin
        backlog[c].delete(i);
        return;
      end
    endfunction

    // Enter the queue behind the queued frames of the same key, with the later launch time
    function void enter_queue(int c, rx_tx_entry entry, longint settled_clock);
      rx_tx_entry last = last_queued(c, entry.key);
      if (last != null && launch_before(entry.launch, last.launch)) begin
        entry.launch = last.launch;
        entry.eligible = 1'b0;
        entry.eligible_clock = -1;
      end
      entry.place = PLACE_QUEUE;
      entry.queued_clock = settled_clock;
      queue[c].push_back(entry);
      changed[c] = 1'b1;
    endfunction

    // Go to the end of the key's chain, into the pool of the launch time if there is one
    function void join_backlog(int c, rx_tx_entry entry, longint joined_clock);
      entry.place = (find_pool(c, entry.launch) != null) ? PLACE_POOL : PLACE_BACKLOG;
      entry.joined_clock = joined_clock;
      backlog[c].push_back(entry);
      changed[c] = 1'b1;
    endfunction

    // Move a queue entry into a pool as one of its held slots
    function void fold_into(int c, rx_pool pool, rx_tx_entry entry);
      remove_entry(c, entry);
      entry.place = PLACE_POOL;
      backlog[c].push_back(entry);
      pool.add(entry.queued_clock);
      changed[c] = 1'b1;
    endfunction

    // A frame that joins while an entry of its launch time may still be on its way in from the backlog could
    // have taken that entry, so the frames of that launch time form a pool
    function void fold_ties(int c, rx_tx_entry copy);
      rx_pool pool = find_pool(c, copy.launch);
      for (int i = queue[c].size() - 1; i >= 0; i--) begin
        rx_tx_entry entry = queue[c][i];
        if (!entry.through_backlog || entry.launch != copy.launch || entry.key == copy.key) continue;
        if (entry.queued_clock <= clock || entry == current[c] || last_queued(c, entry.key) != entry) continue;
        if (pool == null) pool = open_pool(c, copy.launch);
        fold_into(c, pool, entry);
      end
    endfunction

    // Settle the pools that leave no choice. Without slots the frames wait in the backlog, and with one key
    // the first of them hold the slots in the order they were given.
    function void settle_pools(int c);
      for (int p = pools[c].size() - 1; p >= 0; p--) begin
        rx_pool pool = pools[c][p];
        rx_tx_entry members[$];
        bit single = 1'b1;
        pool_members(c, pool, members);
        if (members.size() < pool.slots) begin
          error($sformatf("channel %0d pool of launch %0d has %0d slots for %0d frames", c, pool.launch, pool.slots,
                          members.size()));
        end
        foreach (members[m]) if (members[m].key != members[0].key) single = 1'b0;
        if (pool.slots > 0 && !single) continue;
        members.sort() with (item.serial);
        foreach (members[m]) begin
          if (m < pool.slots) begin
            leave_backlog(c, members[m]);
            enter_queue(c, members[m], pool.ready[m]);
          end else begin
            members[m].place = PLACE_BACKLOG;
          end
        end
        pools[c].delete(p);
      end
    endfunction

    // Earliest launch time of the frames that wait in the backlog
    function bit earliest_waiting(int c, output bit [31:0] launch);
      bit found = 1'b0;
      foreach (backlog[c][i]) begin
        rx_tx_entry entry = backlog[c][i];
        if (in_full_pool(c, entry)) continue;
        if (!found || launch_before(entry.launch, launch)) launch = entry.launch;
        found = 1'b1;
      end
      return found;
    endfunction

    // Give one queue entry to a first frame of the earliest launch time. When first frames of several keys
    // share it, any of them may take the entry, so they form a pool. The operation starts at the later of
    // from and the join of the frame, and the result is the clock by which the frame is surely queued.
    function longint take_earliest(int c, bit [31:0] launch, longint from, int clocks);
      rx_pool pool = find_pool(c, launch);
      rx_tx_entry members[$];
      longint joined[$];
      longint start = from;
      if (pool == null) begin
        rx_tx_entry heads[$];
        heads.delete();
        foreach (backlog[c][i]) begin
          if (backlog[c][i].launch == launch && first_waiting(c, backlog[c][i].key) == backlog[c][i]) begin
            heads.push_back(backlog[c][i]);
          end
        end
        if (heads.size() == 1) begin
          if (heads[0].joined_clock > start) start = heads[0].joined_clock;
          leave_backlog(c, heads[0]);
          heads[0].through_backlog = 1'b1;
          enter_queue(c, heads[0], start + clocks);
          return start + clocks;
        end
        pool = open_pool(c, launch);
      end

      // The new slot needs one more of the pool's frames to have joined than the slots already held
      pool_members(c, pool, members);
      foreach (members[m]) joined.push_back(members[m].joined_clock);
      joined.sort();
      if (pool.slots < joined.size() && joined[pool.slots] > start) start = joined[pool.slots];
      foreach (members[m]) members[m].through_backlog = 1'b1;
      pool.add(start + clocks);
      changed[c] = 1'b1;
      return start + clocks;
    endfunction

    // Launch time that an exchange may give back for a backlog frame of the waiting launch time
    function bit can_give_back(bit [31:0] launch, bit [31:0] waiting);
      bit [31:0] ahead = launch - monotonic_now;
      return launch_before(waiting, launch) && !ahead[31] && ahead > GIVE_BACK_MARGIN_NS;
    endfunction

    // Latest qualifying launch time of the queue. A pool of that launch time gives back one of its frames,
    // else the queue entry with the highest key of it is given back.
    function bit give_back_choice(int c, bit [31:0] waiting, output bit [31:0] launch, output rx_tx_entry back,
                                  output rx_pool pool);
      bit found = 1'b0;
      back = null;
      pool = null;
      foreach (queue[c][i]) begin
        rx_tx_entry entry = queue[c][i];
        if (entry.eligible || entry == current[c] || !can_give_back(entry.launch, waiting)) continue;
        if (last_queued(c, entry.key) != entry) continue;
        if (!found || launch_before(launch, entry.launch) || (launch == entry.launch && entry.key > back.key)) begin
          launch = entry.launch;
          back = entry;
        end
        found = 1'b1;
      end
      foreach (pools[c][p]) begin
        rx_tx_entry members[$];
        if (pools[c][p].slots == 0 || !can_give_back(pools[c][p].launch, waiting)) continue;
        pool_members(c, pools[c][p], members);
        if (members.size() == 0 || members[0].eligible) continue;
        if (!found || !launch_before(pools[c][p].launch, launch)) begin
          launch = pools[c][p].launch;
          pool = pools[c][p];
          back = null;
        end
        found = 1'b1;
      end
      return found;
    endfunction

    // Refill a free entry, counted from the free and at one every REFILL_ROW_CLOCKS in a row, after an exchange
    // under way
    function void refill(int c, bit [31:0] waiting);
      longint from = last_free[c];
      longint bound;
      if (refill_ready[c] > from) from = refill_ready[c];
      if (exchange_until[c] > from) from = exchange_until[c];
      bound = take_earliest(c, waiting, from, REFILL_CLOCKS);
      refill_ready[c] = bound - REFILL_CLOCKS + REFILL_ROW_CLOCKS;
      refill_until[c] = bound;
      if (bound > busy_until[c]) busy_until[c] = bound;
      refill_bounds[c].push_back(bound);

      // A frame dropped at the limit may in fact have met the backlog after this refill
      foreach (drop_open[c][i]) begin
        if (drop_open[c][i] < clock) continue;
        unsure($sformatf("channel %0d refills an entry before a frame dropped at the backlog limit surely joined", c));
        drop_open[c].delete();
        break;
      end
    endfunction

    // Give back the chosen entry, or one frame of the chosen pool, and queue a backlog frame of the waiting launch
    // time in its place. The entry given back becomes the first frame of its key's chain.
    function void exchange(int c, bit [31:0] waiting, bit [31:0] launch, rx_tx_entry back, rx_pool pool);
      longint from = (exchange_until[c] > clock) ? exchange_until[c] : clock;
      longint bound;
      bit [31:0] margin;
      string what;
      if (refill_until[c] > from) from = refill_until[c];
      if (pool != null) begin
        // Queued entries of the pool's launch time may be the one with the highest key, so they join the pool
        for (int i = queue[c].size() - 1; i >= 0; i--) begin
          if (queue[c][i].launch == launch && queue[c][i] != current[c]) fold_into(c, pool, queue[c][i]);
        end
        void'(pool.take());
        what = $sformatf("a frame launching at %0d", launch);
      end else begin
        remove_entry(c, back);
        backlog[c].push_back(back);
        back.place = PLACE_BACKLOG;
        what = back.describe();
      end
      bound = take_earliest(c, waiting, from, EXCHANGE_CLOCKS);
      if (back != null) back.joined_clock = bound;
      exchange_until[c] = bound;
      if (bound > busy_until[c]) busy_until[c] = bound;
      given_back++;
      review_given_back++;
      if (current[c] != null && state[c] == HANDOVER_WAITING) review_give_back_while_held++;

      // The exchange may come as late as its bound, where the entry must still be far enough from its launch
      margin = launch - (monotonic_now + 32'((bound - clock + 1) * CLOCK_NS));
      if (margin[31] || margin <= GIVE_BACK_MARGIN_NS) begin
        unsure($sformatf("channel %0d gives back %s that may be within %0d ns of its launch by the exchange", c, what,
                         GIVE_BACK_MARGIN_NS));
      end
      note($sformatf("channel %0d gives back %s for a frame launching at %0d", c, what, waiting));
    endfunction

    // Refill and exchange until the queue holds the earliest frames the rules allow
    function void update_places(int c);
      while (refill_bounds[c].size() > 0 && refill_bounds[c][0] < clock) void'(refill_bounds[c].pop_front());
      while (drop_open[c].size() > 0 && drop_open[c][0] < clock) void'(drop_open[c].pop_front());
      if (!changed[c]) return;
      forever begin
        bit [31:0] waiting;
        bit [31:0] launch;
        rx_tx_entry back;
        rx_pool pool;
        settle_pools(c);
        if (!earliest_waiting(c, waiting)) break;
        if (queued_count(c) < QUEUE_ENTRIES) begin
          refill(c, waiting);
          continue;
        end
        if (!give_back_choice(c, waiting, launch, back, pool)) break;
        exchange(c, waiting, launch, back, pool);
      end
      changed[c] = 1'b0;
    endfunction

    // A frame of a pool offered by the channel holds one of the pool's slots, the earliest that remains
    function bit resolve_pool(int c, rx_tx_entry entry);
      rx_pool pool = find_pool(c, entry.launch);
      longint ready;
      if (entry.place != PLACE_POOL || pool == null || pool.slots == 0) return 1'b0;
      ready = pool.take();
      leave_backlog(c, entry);
      enter_queue(c, entry, (ready < clock) ? ready : clock);
      settle_pools(c);
      return 1'b1;
    endfunction

    // A pool whose settled slots outnumber its frames with keys at or above the offered one surely queues a
    // lower key
    function void check_pool_order(int c, rx_tx_entry got);
      foreach (pools[c][p]) begin
        rx_tx_entry members[$];
        rx_tx_entry lowest = null;
        int above = 0;
        int settled = pools[c][p].settled(clock);
        pool_members(c, pools[c][p], members);
        if (members.size() == 0 || !members[0].eligible) continue;
        foreach (members[m]) begin
          if (members[m].key >= got.key) above++;
          else if (lowest == null || members[m].key < lowest.key) lowest = members[m];
        end
        if (settled <= above) continue;
        error($sformatf("channel %0d offers %s while %0d frames launching at %0d are queued and only %0d of them have a key at or above it, such as %s below",
                        c, got.describe(), settled, pools[c][p].launch, above, lowest.describe()));
      end
    endfunction

    // Report a channel that stays idle while a frame is surely queued and due, once per idle spell
    function void check_idle(int c, rx_can_pins_t pin);
      longint ready = idle_since[c] + 1;
      longint since = -1;
      string what;
      if (enabled_since[c] + 1 > ready) ready = enabled_since[c] + 1;
      if (state[c] != HANDOVER_IDLE || !channel_enable[c] || clock < ready || idle_reported[c]) return;
      if (pin.valid && pin.first) return;
      foreach (queue[c][i]) begin
        rx_tx_entry entry = queue[c][i];
        longint from = entry.eligible_clock;
        if (!entry.eligible) continue;
        if (entry.queued_clock > from) from = entry.queued_clock;
        if (entry.certain_clock > from) from = entry.certain_clock;
        if (from > clock || (since >= 0 && from >= since)) continue;
        since = from;
        what = entry.describe();
      end
      foreach (pools[c][p]) begin
        rx_tx_entry members[$];
        longint from;
        pool_members(c, pools[c][p], members);
        if (pools[c][p].slots == 0 || members.size() == 0 || !members[0].eligible) continue;
        from = pools[c][p].ready[0];
        if (members[0].eligible_clock > from) from = members[0].eligible_clock;
        if (from > clock || (since >= 0 && from >= since)) continue;
        since = from;
        what = $sformatf("one of %0d frames launching at %0d", members.size(), pools[c][p].launch);
      end
      if (since < 0) return;
      idle_reported[c] = 1'b1;
      error($sformatf("channel %0d is idle at clock %0d while %s is queued and due from clock %0d", c, clock, what,
                      (since > ready) ? since : ready));
    endfunction

    // Take in one copy at CAN egress. A late copy is counted, and the others go to the queue when it has room
    // and the backlog is empty, else to the end of their key's chain in the backlog below its limit.
    function void enqueue(rx_tx_entry copy, longint window_clocks);
      int c = copy.channel;
      rx_tx_entry last;
      longint base = clock + window_clocks;
      longint ready = (busy_until[c] > intake_free) ? busy_until[c] : intake_free;
      copy.key = order_key(copy.ide, copy.id);
      copy.serial = serial++;
      copy.arrival_clock = clock;
      last = last_held(c, copy.key);

      // Copies of one container come in order, but a local forward and a copy meet in any order
      if (last != null && last.local_forward != copy.local_forward && last.certain_clock > clock) begin
        unsure($sformatf("%s and %s reach CAN egress in either order", last.describe(), copy.describe()));
      end
      if (copy.local_forward) copy.late = 1'b0;
      if (copy.late) begin
        late_count++;
        counters.add(SET_CHANNEL, c, STAT_LATE);
      end
      copy.launch = copy.own_launch;
      if (queued_count(c) < QUEUE_ENTRIES && backlog_count(c) == 0) begin
        copy.certain_clock = (ready + ENTRY_CLOCKS > base) ? ready + ENTRY_CLOCKS : base;
        enter_queue(c, copy, copy.certain_clock);
        return;
      end

      // The intake waits for the channel, then the join, and behind a full queue the exchange that may follow
      begin
        longint start = (base + UNDER_WAY_CLOCKS > ready) ? base + UNDER_WAY_CLOCKS : ready;
        longint joined = start + JOIN_CLOCKS;
        int count = backlog_count(c);
        int lagging = 0;
        copy.certain_clock = start;
        if (start > intake_free) intake_free = start;
        busy_until[c] = joined + ((queued_count(c) >= QUEUE_ENTRIES) ? EXCHANGE_CLOCKS : 0);
        foreach (refill_bounds[c][i]) if (refill_bounds[c][i] > clock) lagging++;
        if (count < backlog_limit[c]) begin
          if (count + lagging >= backlog_limit[c]) begin
            unsure($sformatf("%s may meet the backlog of channel %0d at its limit before a refill under way", copy.describe(),
                             c));
          end
          if (last != null) begin
            if (last.place != PLACE_QUEUE && launch_before(copy.launch, last.launch)) review_same_id_held++;
            copy.launch = later_launch(copy.launch, last.launch);
          end
          fold_ties(c, copy);
          join_backlog(c, copy, joined);
          backlog_entered++;
          return;
        end
        drop_open[c].push_back(joined);
      end

      // Dropped at the limit
      counters.add(SET_CHANNEL, c, DROP_TX_QUEUE_FULL);
      buffer.release_frame(copy.stream, copy.cell_kinds);
      tx_queue_full[c]++;
      if (!copy.local_forward) begin
        limit_dropped[longint'(copy.stream) * 65536 + copy.container][c] = 1'b1;
        for (int other = 0; other < NUM_CAN; other++) begin
          longint sent_key = longint'(copy.container) * NUM_CAN + other;
          if (other != c && container_sent.exists(sent_key)) begin
            review_limit_drop_beside_delivery++;
            break;
          end
        end
      end
      note($sformatf("%s dropped, backlog of channel %0d holds %0d frames of %0d keys", copy.describe(), c,
                     backlog_count(c), backlog_keys(c)));
    endfunction

    // A launch reached in the previous clock's monotonic count makes a frame due
    function void reach_launch(rx_tx_entry entry);
      if (entry.eligible) return;
      if (time_reached(monotonic_now, entry.launch)) begin
        entry.eligible = 1'b1;
        entry.eligible_clock = clock;
      end
    endfunction

    // Lowest eligible queue entry in ID order and arrival order. sure_only takes only frames surely arrived and
    // settled in the queue, and backlog frames count too without it.
    function rx_tx_entry first_eligible(int c, bit sure_only, rx_tx_entry except = null);
      rx_tx_entry best;
      foreach (queue[c][i]) begin
        rx_tx_entry entry = queue[c][i];
        if (entry == except || !entry.eligible) continue;
        if (sure_only && (clock < entry.certain_clock || clock < entry.queued_clock)) continue;
        if (best == null || entry.key < best.key || (entry.key == best.key && entry.serial < best.serial)) best = entry;
      end
      if (!sure_only) begin
        foreach (backlog[c][i]) begin
          rx_tx_entry entry = backlog[c][i];
          if (entry == except || !entry.eligible) continue;
          if (best == null || entry.key < best.key) best = entry;
        end
      end
      return best;
    endfunction

    // One clock of the time output and the transmit pins of every channel
    function void clock_edge(bit [31:0] time_sample, longint now_ns, rx_can_pins_t pins[NUM_CAN]);
      release_offers_on_hold();
      clock++;

      // A step moves the linear time only, so launch times keep their distance
      if (time_started) begin
        bit [31:0] jump = time_sample - time_now;
        foreach (queue[c]) begin
          foreach (queue[c][i]) reach_launch(queue[c][i]);
          foreach (backlog[c][i]) reach_launch(backlog[c][i]);
        end
        if (jump != 32'(CLOCK_NS)) begin
          bit [31:0] offset = jump - 32'(CLOCK_NS);
          step_total += offset;
          if ($signed(offset) > 0) stepped_forward = 1'b1;
          foreach (queue[c]) begin
            foreach (queue[c][i]) if (!queue[c][i].eligible) queue[c][i].held_over_step = 1'b1;
            foreach (backlog[c][i]) if (!backlog[c][i].eligible) backlog[c][i].held_over_step = 1'b1;
          end
          note($sformatf("time step of %0d ns seen, %0d frames held keep their launch times", $signed(offset), held()));
          if (clock <= pass_pending_until) begin
            unsure($sformatf("time step of %0d ns while a container may be in the unpacker's first pass", $signed(offset)));
          end
        end
      end
      time_now = time_sample;
      monotonic_now = time_sample - step_total;
      time_started = 1'b1;
      if (!operational) return;
      for (int c = 0; c < NUM_CAN; c++) update_places(c);
      for (int c = 0; c < NUM_CAN; c++) count_due(c);
      for (int c = 0; c < NUM_CAN; c++) channel_edge(c, pins[c], now_ns);
    endfunction

    // Count a clock with more frames of one channel due than the queue holds
    function void count_due(int c);
      int due = 0;
      if (backlog[c].size() == 0) return;
      foreach (queue[c][i]) due += queue[c][i].eligible;
      foreach (backlog[c][i]) due += backlog[c][i].eligible;
      if (due > QUEUE_ENTRIES) review_due_over_queue++;
    endfunction

    function void remove_entry(int c, rx_tx_entry entry);
      foreach (queue[c][i]) if (queue[c][i] == entry) begin
        queue[c].delete(i);
        changed[c] = 1'b1;
        return;
      end
    endfunction

    // Report a frame that the block offered while the backlog rules keep it in the backlog, then move it into
    // the queue and give back the latest entry not due, so that the model follows the block
    function void take_into_queue(int c, rx_tx_entry entry);
      rx_tx_entry back = null;
      queue_resyncs++;
      error($sformatf("channel %0d offers %s, which the backlog rules keep in the backlog", c, entry.describe()));
      leave_backlog(c, entry);
      enter_queue(c, entry, clock);
      if (queued_count(c) > QUEUE_ENTRIES) begin
        foreach (queue[c][i]) begin
          rx_tx_entry other = queue[c][i];
          if (other == entry || other.eligible || other == current[c] || last_queued(c, other.key) != other) continue;
          if (back == null || launch_before(back.launch, other.launch)) back = other;
        end
        if (back != null) begin
          remove_entry(c, back);
          backlog[c].push_back(back);
          back.place = PLACE_BACKLOG;
          back.joined_clock = clock;
        end
      end
      settle_pools(c);
    endfunction

    function void channel_edge(int c, rx_can_pins_t pin, longint now_ns);
      rx_tx_entry sitting = current[c];
      bit status_taken = 1'b0;

      // Status
      if (pin.status_valid) begin
        if (sitting != null && state[c] == HANDOVER_WAITING && pin.status_tag == next_tag[c] - 4'd1) begin
          status_taken = 1'b1;
          if (pin.status_done) begin
            counters.add(SET_CHANNEL, c, STAT_FRAMES_OUT);
            remove_entry(c, sitting);
            last_free[c] = clock;
            buffer.release_frame(sitting.stream, sitting.cell_kinds);
            sitting.done_clock = clock;
            delivered[c].push_back(sitting);
            note_sent(c, sitting);
            if (verbose > 1) note($sformatf("%s sent, status in clock %0d", sitting.describe(), clock));
          end else begin
            counters.add(SET_CHANNEL, c, STAT_ABORTS);
            aborts_seen[c]++;
            note($sformatf("%s aborted in clock %0d, it competes again", sitting.describe(), clock));
          end
          current[c] = null;
          state[c] = HANDOVER_IDLE;
          idle_since[c] = clock;
          idle_since_ns[c] = now_ns;
          lower_since[c] = -1;
          abort_missed[c] = 1'b0;
        end else begin
          counters.add(SET_CHANNEL, c, STAT_STALE_STATUS);
          note($sformatf("channel %0d status with tag %0d ignored as stale", c, pin.status_tag));
        end
      end

      // Abort request while a frame sits in the controller
      if (state[c] == HANDOVER_PAYLOAD || state[c] == HANDOVER_WAITING) begin
        rx_tx_entry lower = first_eligible(c, 1'b1, sitting);
        bit due = (lower != null && lower.key < sitting.key);
        rx_tx_entry maybe = first_eligible(c, 1'b0, sitting);
        bit possible = (maybe != null && maybe.key < sitting.key);
        if (due && lower_since[c] < 0) lower_since[c] = clock;
        if (pin.abort_request && !possible && !abort_previous[c]) begin
          error($sformatf("channel %0d raises abort_request for %s with no lower ID eligible", c, sitting.describe()));
        end
        if (!pin.abort_request && due && clock - lower_since[c] > 2 && !abort_missed[c]) begin
          error($sformatf("channel %0d has %s eligible below %s in the controller for %0d clocks without abort_request",
                          c, lower.describe(), sitting.describe(), clock - lower_since[c]));
          abort_missed[c] = 1'b1;
        end
      end else if (status_taken) begin
        // The frame sits until its status is taken, so a lower ID queued in the clock before may raise the
        // request in the status clock itself
        rx_tx_entry maybe = first_eligible(c, 1'b0, sitting);
        if (pin.abort_request && !abort_previous[c] && !(maybe != null && maybe.key < sitting.key)) begin
          error($sformatf("channel %0d raises abort_request for %s with no lower ID eligible", c, sitting.describe()));
        end
      end else if (pin.abort_request && (!abort_previous[c] || clock > idle_since[c] + 2)) begin
        error($sformatf("channel %0d drives abort_request with no frame in the controller", c));
      end
      abort_previous[c] = pin.abort_request;
      check_idle(c, pin);

      // Header offered
      if (pin.valid && pin.first && state[c] == HANDOVER_IDLE) begin
        rx_tx_entry got;
        rx_tx_entry want;
        bit [29:0] key = order_key(pin.ide, pin.id);
        int same = 0;

        // The block must offer the first held frame of the ID, whatever its place
        foreach (queue[c][i]) if (queue[c][i].key == key) begin
          same++;
          if (got == null || queue[c][i].serial < got.serial) got = queue[c][i];
        end
        foreach (backlog[c][i]) if (backlog[c][i].key == key) begin
          same++;
          if (got == null || backlog[c][i].serial < got.serial) got = backlog[c][i];
        end
        if (got == null) begin
          error($sformatf("channel %0d offers id 0x%0h%s, which no held frame has", c, pin.id, pin.ide ? "x" : ""));
        end else begin
          if (same > 1) same_id_checked++;
          if (!got.eligible) begin
            error($sformatf("channel %0d offers %s before its launch, monotonic count %0d", c, got.describe(),
                            monotonic_now));
          end
          if (got.place != PLACE_QUEUE && !resolve_pool(c, got)) take_into_queue(c, got);
          want = first_eligible(c, 1'b1);
          if (want != null && want != got && want.key < got.key) begin
            error($sformatf("channel %0d offers %s while %s comes first in ID order", c, got.describe(), want.describe()));
          end
          check_pool_order(c, got);
          idle_reported[c] = 1'b0;
          if (got.fdf != pin.fdf || got.brs != pin.brs || got.esi != pin.esi || got.dlc != pin.dlc) begin
            error($sformatf("channel %0d header of %s has flags %b%b%b dlc %0d", c, got.describe(), pin.fdf, pin.brs,
                            pin.esi, pin.dlc));
          end
          // Judge an offer on a disabled channel in the next clock, when an enable may turn out to hold from
          // this one
          if (channel_enable[c]) begin
            check_offer_time(c, got, now_ns, got.offers == 0);
          end else begin
            offer_on_hold[c] = got;
            offer_on_hold_ns[c] = now_ns;
            offer_on_hold_first[c] = (got.offers == 0);
          end
          started_clock[c] = clock;
          if (verbose > 1) begin
            note($sformatf("channel %0d offers %s at clock %0d, eligible at %0d, queued at %0d, idle since %0d", c,
                           got.describe(), clock, got.eligible_clock, got.queued_clock, idle_since[c]));
          end
          if (got.offers == 0) begin
            got.offer_ns = now_ns;
            got.idle_ns = idle_since_ns[c];
            got.offer_clock = clock;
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

    // Count a long container whose copies for one channel are all sent, and a copy sent while another channel
    // dropped the same container's copy above its backlog limit
    function void note_sent(int c, rx_tx_entry entry);
      longint key = longint'(entry.container) * NUM_CAN + c;
      longint dropped_key = longint'(entry.stream) * 65536 + entry.container;
      if (entry.local_forward) return;
      container_sent[key]++;
      if (container_copies.exists(key) && container_copies[key] > QUEUE_ENTRIES &&
          container_sent[key] == container_copies[key]) begin
        review_long_container_sent++;
      end
      if (limit_dropped.exists(dropped_key) && (limit_dropped[dropped_key] & ~(6'b1 << c)) != 0) begin
        review_limit_drop_beside_delivery++;
      end
    endfunction

    // Latest clock for an offer. It is within one clock of the launch on an idle channel, within one clock
    // of the status that freed the channel, and for a frame due on arrival, by the end of its arrival window,
    // but never before the frame is surely queued.
    function void check_offer_time(int c, rx_tx_entry entry, longint now_ns, bit first);
      longint ready = idle_since[c] + 1;
      longint expected;
      offer_timing_e timing;
      if (enabled_since[c] + 1 > ready) ready = enabled_since[c] + 1;
      if (entry.local_forward || entry.late || entry.eligible_clock <= entry.certain_clock) begin
        expected = (entry.certain_clock > ready) ? entry.certain_clock : ready;
        if (entry.queued_clock > expected) expected = entry.queued_clock;
        timing = OFFER_ON_ARRIVAL;
      end else if (entry.eligible_clock >= ready && entry.eligible_clock >= entry.queued_clock) begin
        expected = entry.eligible_clock;
        timing = OFFER_AT_LAUNCH;
      end else begin
        expected = ready;
        if (entry.queued_clock > expected) expected = entry.queued_clock;
        timing = OFFER_AFTER_STATUS;
      end
      if (first) begin
        entry.expected_clock = expected;
        entry.timing = timing;
      end
      case (timing)
        OFFER_AT_LAUNCH: offers_at_launch++;
        OFFER_AFTER_STATUS: offers_after_status++;
        default: offers_on_arrival++;
      endcase
      if (timing != OFFER_ON_ARRIVAL) offers_timed++;
      if (entry.local_forward && !entry.late && clock <= expected) review_local_on_arrival++;
      if (entry.held_over_step && timing == OFFER_AT_LAUNCH && clock <= expected) review_launch_kept_over_step++;
      if (clock > expected) begin
        error($sformatf("channel %0d offers %s %0d clocks late: %s at clock %0d, eligible at %0d, channel ready at %0d",
                        c, entry.describe(), clock - expected, timing.name(), expected, entry.eligible_clock,
                        ready));
      end
    endfunction

    // Frames still held at the end of a test
    function int held();
      int total = 0;
      foreach (queue[c]) total += queue[c].size() + backlog[c].size();
      return total;
    endfunction

    function int held_on(int c);
      return queue[c].size() + backlog[c].size();
    endfunction

    // Frames delivered with the same ID must have arrived in the order they were sent
    function int check_same_id_order(int c);
      int last_serial[bit [29:0]];
      int pairs = 0;
      foreach (delivered[c][i]) begin
        rx_tx_entry entry = delivered[c][i];
        if (last_serial.exists(entry.key)) begin
          pairs++;
          if (last_serial[entry.key] > entry.serial) error($sformatf("channel %0d sent %s after a later frame of its ID", c, entry.describe()));
        end
        last_serial[entry.key] = entry.serial;
      end
      return pairs;
    endfunction

    // Report how every delivered frame of deterministic CAN egress was timed and check same-ID order.
    // The result is the number of frames offered after their bound.
    function int acceptance(string label, output int frames, output int at_launch, output int pairs);
      int timing[4];
      int late_offers = 0;
      pairs = 0;
      frames = 0;
      for (int c = 0; c < NUM_CAN; c++) begin
        pairs += check_same_id_order(c);
        foreach (delivered[c][i]) begin
          rx_tx_entry entry = delivered[c][i];
          frames++;
          timing[int'(entry.timing)]++;
          if (entry.timing != OFFER_UNTIMED && entry.offer_clock > entry.expected_clock) late_offers++;
        end
      end
      $display("%s: CAN egress acceptance over %0d frames: %0d offered within one clock of their launch on an idle controller,",
               label, frames, timing[OFFER_AT_LAUNCH]);
      $display("%s:   %0d within one clock of the status that freed the controller, %0d on arrival (late or local), %0d untimed;",
               label, timing[OFFER_AFTER_STATUS], timing[OFFER_ON_ARRIVAL], timing[OFFER_UNTIMED]);
      $display("%s:   %0d offered after their bound, %0d same-ID pairs in order", label, late_offers, pairs);
      at_launch = timing[OFFER_AT_LAUNCH];
      return late_offers;
    endfunction
  endclass

endpackage
