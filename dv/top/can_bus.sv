// CAN bus models

package can_bus_types_pkg;
  timeunit 1ns; timeprecision 1ps;

  // Beat offered on the receive handover
  typedef struct packed {
    logic        first;
    logic        last;
    logic [31:0] data;
    logic [28:0] id;
    logic        ide;
    logic        fdf;
    logic        brs;
    logic        esi;
    logic [3:0]  dlc;
    logic [31:0] timestamp;
    int          serial;
  } can_rx_beat_t;

  // Beat seen on the transmit handover
  typedef struct {
    logic        first;
    logic        last;
    logic [31:0] data;
    logic [28:0] id;
    logic        ide;
    logic        fdf;
    logic        brs;
    logic        esi;
    logic [3:0]  dlc;
    logic [3:0]  tag;
    real         sim_ns;
    logic [31:0] block_ns;
    int          reset_epoch;
  } can_tx_beat_t;

  // Receive beat taken by the block
  typedef struct {
    int          serial;
    logic        first;
    logic        last;
    real         sim_ns;
    logic [31:0] block_ns;
    int          reset_epoch;
  } can_rx_taken_t;

  // Status returned to the block
  typedef struct packed {
    logic [3:0] tag;
    logic       done;
    logic       frees_buffer;
  } can_status_t;

  // Called by the handover interface on the clock, so that no thread waits on it
  virtual class can_handover_listener;
    virtual function void receive_taken(can_rx_taken_t taken);
    endfunction

    virtual function void transmit_beat(can_tx_beat_t beat);
    endfunction

    virtual function void abort_raised();
    endfunction

    virtual function void block_reset();
    endfunction
  endclass

endpackage

// Handover pins of one channel, driven and sampled on the clock
interface can_handover_if (
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;
  import can_bus_types_pkg::*;

  logic        rst_n;
  logic [31:0] time_ns;

  logic        rx_valid = 1'b0;
  logic        rx_ready;
  logic        rx_first = 1'b0;
  logic        rx_last = 1'b0;
  logic [31:0] rx_data = '0;
  logic [28:0] rx_id = '0;
  logic        rx_ide = 1'b0;
  logic        rx_fdf = 1'b0;
  logic        rx_brs = 1'b0;
  logic        rx_esi = 1'b0;
  logic [3:0]  rx_dlc = '0;
  logic [31:0] rx_timestamp = '0;

  logic        tx_valid;
  logic        tx_ready = 1'b0;
  logic        tx_first;
  logic        tx_last;
  logic [31:0] tx_data;
  logic [28:0] tx_id;
  logic        tx_ide;
  logic        tx_fdf;
  logic        tx_brs;
  logic        tx_esi;
  logic [3:0]  tx_dlc;
  logic [3:0]  tx_tag;
  logic        tx_status_valid = 1'b0;
  logic [3:0]  tx_status_tag = '0;
  logic        tx_status_done = 1'b0;
  logic        tx_abort_request;

  // Settings
  int          rx_gap_percent = 20;
  int          tx_stall_percent = 0;
  int          tx_buffers = 1;
  bit          check_protocol = 1'b1;

  can_rx_beat_t  rx_queue[$];
  can_status_t   status_queue[$];
  can_handover_listener listener;
  int            reset_epoch = 0;
  int            tx_headers_taken = 0;
  int            tx_buffers_freed = 0;
  int            tx_buffers_dropped = 0;
  int            protocol_errors = 0;

  bit            tx_in_frame = 1'b0;
  logic          tx_was_stalled = 1'b0;
  can_tx_beat_t  tx_stalled_beat;
  logic          reset_seen = 1'b0;
  logic          abort_seen = 1'b0;
  bit [31:0]     stall_state = 32'h1234_5677;

  function automatic bit roll(int percent);
    if (percent <= 0) return 1'b1;
    stall_state ^= stall_state << 13;
    stall_state ^= stall_state >> 17;
    stall_state ^= stall_state << 5;
    return (stall_state % 100) >= percent;
  endfunction

  function automatic can_tx_beat_t sample_tx();
    can_tx_beat_t beat;
    beat.first = tx_first;
    beat.last = tx_last;
    beat.data = tx_data;
    beat.id = tx_id;
    beat.ide = tx_ide;
    beat.fdf = tx_fdf;
    beat.brs = tx_brs;
    beat.esi = tx_esi;
    beat.dlc = tx_dlc;
    beat.tag = tx_tag;
    beat.sim_ns = $realtime;
    beat.block_ns = time_ns;
    beat.reset_epoch = reset_epoch;
    return beat;
  endfunction

  function automatic void check_stalled_header();
    if (tx_valid !== 1'b1) begin
      protocol_errors++;
      $display("ERROR can transmit handover: tx_valid dropped before the beat was taken at %0t", $realtime);
    end else if (tx_stalled_beat.first && (tx_first !== 1'b1 || tx_id !== tx_stalled_beat.id
                 || tx_dlc !== tx_stalled_beat.dlc || tx_tag !== tx_stalled_beat.tag
                 || {tx_ide, tx_fdf, tx_brs, tx_esi} !== {tx_stalled_beat.ide, tx_stalled_beat.fdf,
                                                         tx_stalled_beat.brs, tx_stalled_beat.esi})) begin
      protocol_errors++;
      $display("ERROR can transmit handover: header beat changed while stalled at %0t", $realtime);
    end
  endfunction

  // Count resets so that logs can tell a frame cut by one
  always @(posedge clk) begin
    if (rst_n === 1'b0 && !reset_seen) begin
      reset_epoch <= reset_epoch + 1;
      if (listener != null) listener.block_reset();
    end
    reset_seen <= (rst_n === 1'b0);
  end

  // Drive the receive handover with random gaps. A beat at a clock edge with rst_n low is not
  // taken, because the block is in reset there whatever its ready shows.
  always @(posedge clk) begin
    if (rx_valid === 1'b1 || rx_queue.size() > 0) begin
      bit moved;
      moved = (rx_valid === 1'b1) && (rx_ready === 1'b1) && (rst_n === 1'b1);
      if (moved) begin
        can_rx_taken_t taken;
        taken.serial = rx_queue[0].serial;
        taken.first = rx_queue[0].first;
        taken.last = rx_queue[0].last;
        taken.sim_ns = $realtime;
        taken.block_ns = time_ns;
        taken.reset_epoch = reset_epoch;
        void'(rx_queue.pop_front());
        if (listener != null) listener.receive_taken(taken);
      end
      if (moved || rx_valid !== 1'b1) begin
        if (rx_queue.size() > 0 && roll(rx_gap_percent)) begin
          rx_valid <= 1'b1;
          rx_first <= rx_queue[0].first;
          rx_last <= rx_queue[0].last;
          rx_data <= rx_queue[0].data;
          rx_id <= rx_queue[0].id;
          rx_ide <= rx_queue[0].ide;
          rx_fdf <= rx_queue[0].fdf;
          rx_brs <= rx_queue[0].brs;
          rx_esi <= rx_queue[0].esi;
          rx_dlc <= rx_queue[0].dlc;
          rx_timestamp <= rx_queue[0].timestamp;
        end else begin
          rx_valid <= 1'b0;
        end
      end
    end
  end

  // Take transmit beats while a buffer is free
  always @(posedge clk) begin
    bit moved;
    bit in_frame;
    int held;
    moved = (tx_valid === 1'b1) && (tx_ready === 1'b1) && (rst_n === 1'b1);

    // Check that a stalled beat is held with its header fields
    if (check_protocol && tx_was_stalled && rst_n === 1'b1) check_stalled_header();
    tx_was_stalled <= (tx_valid === 1'b1) && (tx_ready !== 1'b1) && (rst_n === 1'b1);
    if (tx_valid === 1'b1) tx_stalled_beat <= sample_tx();

    in_frame = tx_in_frame && (rst_n === 1'b1);
    held = tx_headers_taken - tx_buffers_freed - tx_buffers_dropped;
    if (moved) begin
      if (tx_first === 1'b1) begin
        tx_headers_taken <= tx_headers_taken + 1;
        held++;
      end
      in_frame = (tx_last !== 1'b1);
      if (listener != null) listener.transmit_beat(sample_tx());
    end
    tx_in_frame <= in_frame;
    tx_ready <= (in_frame || held < tx_buffers) && roll(tx_stall_percent);

    abort_seen <= (tx_abort_request === 1'b1);
    if (tx_abort_request === 1'b1 && abort_seen !== 1'b1 && listener != null) listener.abort_raised();
  end

  // Return one status per clock
  always @(posedge clk) begin
    if (status_queue.size() > 0) begin
      tx_status_valid <= 1'b1;
      tx_status_tag <= status_queue[0].tag;
      tx_status_done <= status_queue[0].done;
      if (status_queue[0].frees_buffer) tx_buffers_freed <= tx_buffers_freed + 1;
      void'(status_queue.pop_front());
    end else if (tx_status_valid !== 1'b0) begin
      tx_status_valid <= 1'b0;
    end
  end

endinterface

// Bus timing waits on computed delays, which Verilator flags as possibly zero
// verilator lint_off ZERODLY
package can_bus_pkg;
  timeunit 1ns; timeprecision 1ps;
  import can_bus_types_pkg::*;

  typedef enum {
    NODE_PERIODIC,
    NODE_RANDOM,
    NODE_BABBLER,
    NODE_CONTROLLER
  } can_node_kind_e;

  // Seeded generator, one per object, so that streams do not depend on thread order
  class can_random;
    bit [63:0] state;

    function new(int unsigned seed);
      state = {32'h9E3779B9, seed} ^ 64'h2545F4914F6CDD1D;
      if (state == 0) state = 64'd1;
      repeat (4) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + int'(next() % (64'(high) - 64'(low) + 64'd1));
    endfunction

    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    function bit chance(real probability);
      return uniform() < probability;
    endfunction
  endclass

  // Data length of a DLC
  function automatic int dlc_bytes(bit fdf, bit [3:0] dlc);
    int fd_lengths[16] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64};
    if (!fdf) return (dlc > 8) ? 8 : int'(dlc);
    return fd_lengths[dlc];
  endfunction

  class can_frame;
    bit [28:0]    id;
    bit           ide;
    bit           fdf;
    bit           brs;
    bit           esi;
    bit [3:0]     dlc;
    byte unsigned data[$];

    int           channel;
    int           node;
    int           serial;
    int           retries;

    // Bus times in simulation nanoseconds
    real          queued_ns;
    real          sof_ns;
    real          eof_ns;
    bit [31:0]    timestamp;

    // Receive handover to the block
    real          header_taken_ns;
    real          handover_ns;
    bit [31:0]    handover_block_ns;
    bit           cut_by_reset;

    // Transmit handover from the block
    bit [3:0]     tag;
    real          taken_ns;
    bit [31:0]    taken_block_ns;
    int           taken_epoch;
    bit           done;
    bit           aborted;
    bit           on_bus;

    function int length();
      return dlc_bytes(fdf, dlc);
    endfunction

    function void fill_random(can_random random);
      data.delete();
      for (int i = 0; i < length(); i++) data.push_back(byte'(random.range(0, 255)));
    endfunction

    function can_frame copy();
      can_frame other = new();
      other.id = id;
      other.ide = ide;
      other.fdf = fdf;
      other.brs = brs;
      other.esi = esi;
      other.dlc = dlc;
      other.data = data;
      other.channel = channel;
      other.node = node;
      other.serial = serial;
      other.retries = retries;
      other.queued_ns = queued_ns;
      other.sof_ns = sof_ns;
      other.eof_ns = eof_ns;
      other.timestamp = timestamp;
      return other;
    endfunction

    // Lower value wins arbitration: base ID, RTR or SRR, IDE, extension, RRS, FDF
    function bit [32:0] arbitration_key();
      if (!ide) return {id[10:0], 1'b0, 1'b0, fdf, 19'b0};
      return {id[28:18], 1'b1, 1'b1, id[17:0], 1'b0, fdf};
    endfunction

    function bit same_content(can_frame other);
      if (other == null || id != other.id || ide != other.ide || fdf != other.fdf || brs != other.brs
          || esi != other.esi || dlc != other.dlc || data.size() != other.data.size()) return 1'b0;
      foreach (data[i]) if (data[i] != other.data[i]) return 1'b0;
      return 1'b1;
    endfunction

    function string describe();
      string text;
      text = $sformatf("id 0x%0h%s %s%s dlc %0d", id, ide ? "x" : "", fdf ? "fd" : "classic",
                       brs ? " brs" : "", dlc);
      if (data.size() > 0) begin
        text = {text, " data"};
        foreach (data[i]) text = {text, $sformatf(" %02h", data[i])};
      end
      return text;
    endfunction
  endclass

  // Bit counts of one frame with worst-case stuffing
  class can_timing;
    real nominal_bps = 500.0e3;
    real data_bps = 2.0e6;

    localparam int INTERMISSION_BITS = 3;
    localparam int ERROR_FRAME_BITS = 23;

    // Returns bits at the nominal rate (arbitration phase and tail, intermission
    // included) and bits of the data phase
    function void bit_counts(can_frame frame, output int nominal_bits, output int data_bits);
      int bytes = frame.length();
      if (!frame.fdf) begin
        int stuffed = (frame.ide ? 39 : 19) + 8 * bytes + 15;
        nominal_bits = stuffed + (stuffed - 1) / 4 + 10 + INTERMISSION_BITS;
        data_bits = 0;
      end else begin
        int arbitration = frame.ide ? 36 : 17;
        int payload = 5 + 8 * bytes;
        int stuff_all = (arbitration + payload - 1) / 4;
        int stuff_arbitration = (arbitration - 1) / 4;
        int crc = (bytes <= 16) ? 17 : 21;
        int fixed_stuff = (bytes <= 16) ? 6 : 7;
        nominal_bits = arbitration + stuff_arbitration + 10 + INTERMISSION_BITS;
        data_bits = payload + (stuff_all - stuff_arbitration) + 4 + crc + fixed_stuff;
      end
    endfunction

    function real nominal_bit_ns();
      return 1.0e9 / nominal_bps;
    endfunction

    function real data_bit_ns(can_frame frame);
      return (frame.fdf && frame.brs) ? 1.0e9 / data_bps : 1.0e9 / nominal_bps;
    endfunction

    // Whole frame including intermission
    function real frame_ns(can_frame frame);
      int nominal_bits;
      int data_bits;
      bit_counts(frame, nominal_bits, data_bits);
      return nominal_bits * nominal_bit_ns() + data_bits * data_bit_ns(frame);
    endfunction

    function real intermission_ns();
      return INTERMISSION_BITS * nominal_bit_ns();
    endfunction

    // Time from SOF to a given bit of the arbitration and data phases
    function real bit_offset_ns(can_frame frame, int position);
      int nominal_bits;
      int data_bits;
      int arbitration;
      bit_counts(frame, nominal_bits, data_bits);
      arbitration = nominal_bits - 10 - INTERMISSION_BITS;
      if (!frame.fdf || position <= arbitration) return position * nominal_bit_ns();
      return arbitration * nominal_bit_ns() + (position - arbitration) * data_bit_ns(frame);
    endfunction

    function int destroyable_bits(can_frame frame);
      int nominal_bits;
      int data_bits;
      bit_counts(frame, nominal_bits, data_bits);
      return nominal_bits - 10 - INTERMISSION_BITS + data_bits;
    endfunction

    function real error_frame_ns();
      return ERROR_FRAME_BITS * nominal_bit_ns();
    endfunction
  endclass

  typedef class can_bus;

  // One node on a bus, which is a traffic source, a babbler or the block's controller
  class can_node extends can_handover_listener;
    string          name;
    can_node_kind_e kind;
    int             index;
    can_bus         bus;
    can_random      random;
    can_frame       pending[$];
    int             frames_sent;
    int             frames_queued;

    // Traffic settings
    bit [28:0]      id;
    bit             ide;
    int             fd_percent = 50;
    int             brs_percent = 50;
    int             esi_percent = 0;
    int             fixed_dlc = -1;
    real            period_ns;
    real            phase_ns;
    real            start_ns;
    real            stop_ns = 1.0e18;

    function new(string name, can_node_kind_e kind, int unsigned seed);
      this.name = name;
      this.kind = kind;
      random = new(seed);
    endfunction

    function can_frame make_frame();
      can_frame frame = new();
      frame.id = id;
      frame.ide = ide;
      frame.fdf = random.range(0, 99) < fd_percent;
      frame.brs = frame.fdf && random.range(0, 99) < brs_percent;
      frame.esi = frame.fdf && random.range(0, 99) < esi_percent;
      frame.dlc = (fixed_dlc >= 0) ? 4'(fixed_dlc) : 4'(random.range(0, 15));
      frame.fill_random(random);
      return frame;
    endfunction

    function can_frame head();
      can_frame best;
      foreach (pending[i]) begin
        if (best == null || pending[i].arbitration_key() < best.arbitration_key()) best = pending[i];
      end
      return best;
    endfunction

    virtual function void enqueue(can_frame frame);
      frame.node = index;
      frame.queued_ns = $realtime;
      pending.push_back(frame);
      frames_queued++;
      if (bus != null) bus.wake();
    endfunction

    function void remove(can_frame frame);
      foreach (pending[i]) begin
        if (pending[i] == frame) begin
          pending.delete(i);
          return;
        end
      end
    endfunction

    // Called by the bus
    virtual function void prune();
    endfunction

    virtual function void on_sent(can_frame frame);
      remove(frame);
      frames_sent++;
      if (kind == NODE_BABBLER && $realtime < stop_ns) enqueue(make_frame());
    endfunction

    virtual function void on_destroyed(can_frame frame);
    endfunction

    virtual function void on_receive(can_frame frame);
    endfunction

    // Traffic thread
    virtual task run();
      case (kind)
        NODE_PERIODIC: begin
          #(start_ns + phase_ns);
          while ($realtime < stop_ns) begin
            enqueue(make_frame());
            if (period_ns <= 0.0) break;
            #(period_ns);
          end
        end
        NODE_RANDOM: begin
          #(start_ns);
          while (period_ns > 0.0) begin
            #(period_ns * 2.0 * random.uniform());
            if ($realtime >= stop_ns) break;
            enqueue(make_frame());
          end
        end
        NODE_BABBLER: begin
          #(start_ns);
          if ($realtime < stop_ns) enqueue(make_frame());
        end
        default: ;
      endcase
    endtask
  endclass

  // Protocol controller in front of the block's handover ports
  class can_controller extends can_node;
    virtual can_handover_if vif;
    int             rx_fifo_frames = 64;
    int             rx_overflows;
    int             statuses_done;
    int             statuses_aborted;
    can_frame       handed[$];
    can_frame       taken[$];
    mailbox #(can_frame) handed_mailbox;
    mailbox #(can_frame) taken_mailbox;
    int             rx_frames_open;
    int             malformed_from_block;
    can_frame       building;
    int             words_seen;
    int             frames_cut_by_reset;

    function new(string name, virtual can_handover_if vif, int unsigned seed);
      super.new(name, NODE_CONTROLLER, seed);
      this.vif = vif;
      vif.stall_state = seed | 32'd1;
      vif.listener = this;
    endfunction

    function bit [31:0] block_time();
      return vif.time_ns;
    endfunction

    // Hand a frame won by another node to the block
    virtual function void on_receive(can_frame frame);
      can_frame copy;
      int words;
      if (rx_frames_open >= rx_fifo_frames) begin
        rx_overflows++;
        $display("can_bus %0d: receive FIFO full, %s lost at %0t", frame.channel, frame.describe(), $realtime);
        return;
      end
      copy = frame.copy();
      copy.serial = handed.size();
      handed.push_back(copy);
      rx_frames_open++;
      words = (copy.length() + 3) / 4;
      push_rx_beat(copy, 1'b1, words == 0, '0);
      for (int word = 0; word < words; word++) begin
        bit [31:0] value = '0;
        for (int lane = 0; lane < 4; lane++) begin
          if (4 * word + lane < copy.length()) value[8*lane+:8] = copy.data[4*word+lane];
        end
        push_rx_beat(copy, 1'b0, word == words - 1, value);
      end
    endfunction

    function void push_rx_beat(can_frame frame, bit first, bit last, bit [31:0] data);
      can_rx_beat_t beat;
      beat.first = first;
      beat.last = last;
      beat.data = data;
      beat.id = frame.id;
      beat.ide = frame.ide;
      beat.fdf = frame.fdf;
      beat.brs = frame.brs;
      beat.esi = frame.esi;
      beat.dlc = frame.dlc;
      beat.timestamp = frame.timestamp;
      beat.serial = frame.serial;
      vif.rx_queue.push_back(beat);
    endfunction

    // Abort every held frame that is not on the bus while the block asks
    virtual function void prune();
      can_frame keep[$];
      if (vif.tx_abort_request !== 1'b1) return;
      foreach (pending[i]) begin
        if (pending[i].on_bus) begin
          keep.push_back(pending[i]);
        end else begin
          pending[i].aborted = 1'b1;
          statuses_aborted++;
          send_status(pending[i].tag, 1'b0, 1'b1);
        end
      end
      pending = keep;
    endfunction

    virtual function void on_sent(can_frame frame);
      remove(frame);
      frames_sent++;
      frame.done = 1'b1;
      statuses_done++;
      send_status(frame.tag, 1'b1, 1'b1);
    endfunction

    function void send_status(bit [3:0] tag, bit done, bit frees_buffer);
      can_status_t status;
      status.tag = tag;
      status.done = done;
      status.frees_buffer = frees_buffer;
      vif.status_queue.push_back(status);
    endfunction

    // Status for a tag that the controller does not hold, as after a reset
    function void inject_status(bit [3:0] tag, bit done);
      send_status(tag, done, 1'b0);
    endfunction

    virtual function void receive_taken(can_rx_taken_t taken);
      can_frame frame = handed[taken.serial];
      if (taken.first) begin
        frame.header_taken_ns = taken.sim_ns;
        frame.taken_epoch = taken.reset_epoch;
      end
      if (taken.last) begin
        frame.handover_ns = taken.sim_ns;
        frame.handover_block_ns = taken.block_ns;
        frame.cut_by_reset = (taken.reset_epoch != frame.taken_epoch);
        rx_frames_open--;
        if (handed_mailbox != null) void'(handed_mailbox.try_put(frame));
      end
    endfunction

    // Build frames from the block's transmit beats and queue them for the bus
    virtual function void transmit_beat(can_tx_beat_t beat);
      if (beat.first) begin
        if (building != null) report_malformed("header beat before the last beat of the previous frame");
        building = new();
        building.id = beat.id;
        building.ide = beat.ide;
        building.fdf = beat.fdf;
        building.brs = beat.brs;
        building.esi = beat.esi;
        building.dlc = beat.dlc;
        building.tag = beat.tag;
        building.channel = bus.channel;
        building.taken_epoch = beat.reset_epoch;
        words_seen = 0;
      end else if (building == null) begin
        report_malformed("payload beat without a header beat");
        return;
      end else begin
        for (int lane = 0; lane < 4; lane++) begin
          if (building.data.size() < building.length()) building.data.push_back(beat.data[8*lane+:8]);
        end
        words_seen++;
      end
      if (beat.last) begin
        int words_expected = (building.length() + 3) / 4;
        if (words_seen != words_expected) begin
          report_malformed($sformatf("%0d payload words for dlc %0d, expected %0d", words_seen, building.dlc,
                                     words_expected));
        end
        building.taken_ns = beat.sim_ns;
        building.taken_block_ns = beat.block_ns;
        building.serial = taken.size();
        taken.push_back(building);
        if (taken_mailbox != null) void'(taken_mailbox.try_put(building));
        enqueue(building);
        building = null;
      end
    endfunction

    function void report_malformed(string what);
      malformed_from_block++;
      $display("ERROR can_bus %0d: block handover malformed, %s at %0t", bus.channel, what, $realtime);
    endfunction

    virtual function void abort_raised();
      prune();
    endfunction

    // A frame cut by a reset of the block is dropped and its buffer freed
    virtual function void block_reset();
      if (building == null) return;
      frames_cut_by_reset++;
      vif.tx_buffers_dropped++;
      building = null;
    endfunction

  endclass

  // One bus, with arbitration by ID, frame timing, error frames and load
  class can_bus;
    int             channel;
    can_timing      timing;
    can_random      random;
    can_node        nodes[$];
    can_controller  controller;
    bit             started;
    bit             active;

    // Error injection
    real            error_probability;
    bit [28:0]      destroy_id;
    int             destroy_count;

    // Statistics
    can_frame       log[$];
    int             frames_on_bus;
    int             error_frames;
    int             collisions;
    real            busy_ns;
    real            measure_start_ns;
    real            current_start_ns;
    bit             busy;
    bit             keep_log = 1'b1;

    function new(int channel, int unsigned seed);
      this.channel = channel;
      timing = new();
      random = new(seed ^ 32'h5A5A0000 ^ channel);
    endfunction

    function void set_rates(real nominal_bps, real data_bps);
      timing.nominal_bps = nominal_bps;
      timing.data_bps = data_bps;
    endfunction

    function void add_node(can_node node);
      node.index = nodes.size();
      node.bus = this;
      nodes.push_back(node);
    endfunction

    function can_controller add_controller(virtual can_handover_if vif, int unsigned seed);
      controller = new($sformatf("controller%0d", channel), vif, seed);
      add_node(controller);
      return controller;
    endfunction

    function can_node add_periodic(bit [28:0] id, bit ide, bit fdf, bit brs, int dlc, real period_ns,
                                   real phase_ns);
      can_node node = new($sformatf("periodic_%0h", id), NODE_PERIODIC, random.range(1, 32'hFFFFFFFF));
      node.id = id;
      node.ide = ide;
      node.fd_percent = fdf ? 100 : 0;
      node.brs_percent = brs ? 100 : 0;
      node.fixed_dlc = dlc;
      node.period_ns = period_ns;
      node.phase_ns = phase_ns;
      add_node(node);
      return node;
    endfunction

    function can_node add_random(bit [28:0] id, bit ide, int fd_percent, real mean_interval_ns);
      can_node node = new($sformatf("random_%0h", id), NODE_RANDOM, random.range(1, 32'hFFFFFFFF));
      node.id = id;
      node.ide = ide;
      node.fd_percent = fd_percent;
      node.period_ns = mean_interval_ns;
      add_node(node);
      return node;
    endfunction

    function can_node add_babbler(bit [28:0] id, bit ide, bit fdf, int dlc);
      can_node node = new($sformatf("babbler_%0h", id), NODE_BABBLER, random.range(1, 32'hFFFFFFFF));
      node.id = id;
      node.ide = ide;
      node.fd_percent = fdf ? 100 : 0;
      node.brs_percent = fdf ? 100 : 0;
      node.fixed_dlc = dlc;
      add_node(node);
      return node;
    endfunction

    // Mean frame time over every DLC for a share of FD frames with BRS
    function real mean_frame_ns(bit ide, int fd_percent);
      can_frame frame = new();
      real classic_total = 0.0;
      real fd_total = 0.0;
      frame.ide = ide;
      for (int dlc = 0; dlc < 16; dlc++) begin
        frame.dlc = 4'(dlc);
        frame.fdf = 1'b0;
        frame.brs = 1'b0;
        classic_total += timing.frame_ns(frame);
        frame.fdf = 1'b1;
        frame.brs = 1'b1;
        fd_total += timing.frame_ns(frame);
      end
      return (classic_total * (100 - fd_percent) + fd_total * fd_percent) / 1600.0;
    endfunction

    // Random ECUs on consecutive IDs that together load the bus to the target
    function void add_random_load(real load_percent, bit [28:0] first_id, int id_count, bit ide,
                                  int fd_percent);
      real mean_interval = id_count * mean_frame_ns(ide, fd_percent) * 100.0 / load_percent;
      can_node node;
      for (int i = 0; i < id_count; i++) begin
        node = add_random(first_id + 29'(i), ide, fd_percent, mean_interval);
        node.brs_percent = 100;
      end
    endfunction

    // Periodic ECUs, one DLC each in turn, with periods set for the target load
    function void add_periodic_load(real load_percent, bit [28:0] first_id, int id_count, bit ide,
                                    int fd_percent);
      can_frame frame = new();
      for (int i = 0; i < id_count; i++) begin
        bit fdf = random.range(0, 99) < fd_percent;
        real period;
        frame.ide = ide;
        frame.fdf = fdf;
        frame.brs = fdf;
        frame.dlc = 4'(i % 16);
        period = id_count * timing.frame_ns(frame) * 100.0 / load_percent;
        void'(add_periodic(first_id + 29'(i), ide, fdf, fdf, i % 16, period, period * random.uniform()));
      end
    endfunction

    // Destroy the next frames of one ID with an error frame
    function void destroy_next(bit [28:0] id, int count);
      destroy_id = id;
      destroy_count = count;
    endfunction

    function void start_measure();
      measure_start_ns = $realtime;
      busy_ns = 0.0;
      if (busy) current_start_ns = $realtime;
    endfunction

    function real load_percent();
      real elapsed = $realtime - measure_start_ns;
      real total = busy_ns + (busy ? $realtime - current_start_ns : 0.0);
      if (elapsed <= 0.0) return 0.0;
      return 100.0 * total / elapsed;
    endfunction

    function void pick(output can_node winner_node, output can_frame winner);
      winner = null;
      winner_node = null;
      foreach (nodes[i]) begin
        can_frame candidate;
        nodes[i].prune();
        candidate = nodes[i].head();
        if (candidate == null) continue;
        if (winner != null && candidate.arbitration_key() == winner.arbitration_key()) begin
          collisions++;
          $display("ERROR can_bus %0d: nodes %s and %s arbitrate with the same ID 0x%0h", channel,
                   winner_node.name, nodes[i].name, candidate.id);
        end
        if (winner == null || candidate.arbitration_key() < winner.arbitration_key()) begin
          winner = candidate;
          winner_node = nodes[i];
        end
      end
    endfunction

    function bit should_destroy(can_frame frame);
      if (destroy_count > 0 && frame.id == destroy_id) begin
        destroy_count--;
        return 1'b1;
      end
      return error_probability > 0.0 && random.chance(error_probability);
    endfunction

    // Serve frames while any is pending, then stop until the next wake
    task serve();
      #0.001;
      forever begin
        can_node winner_node;
        can_frame winner;
        real duration;

        pick(winner_node, winner);
        if (winner == null) begin
          active = 1'b0;
          return;
        end

        busy = 1'b1;
        current_start_ns = $realtime;
        winner.sof_ns = $realtime;
        winner.channel = channel;
        winner.timestamp = (controller != null) ? controller.block_time() : 32'(longint'($realtime));
        duration = timing.frame_ns(winner);

        // Destroy the frame at a random bit and retry it after the error frame
        if (should_destroy(winner)) begin
          real error_at = timing.bit_offset_ns(winner, random.range(1, timing.destroyable_bits(winner) - 1));
          winner.on_bus = 1'b1;
          #(error_at + timing.error_frame_ns());
          winner.on_bus = 1'b0;
          winner.retries++;
          error_frames++;
          busy_ns += $realtime - current_start_ns;
          busy = 1'b0;
          winner_node.on_destroyed(winner);
          continue;
        end

        winner.on_bus = 1'b1;
        #(duration - timing.intermission_ns());
        winner.on_bus = 1'b0;
        winner.eof_ns = $realtime;
        frames_on_bus++;
        if (keep_log) log.push_back(winner);
        winner_node.on_sent(winner);
        foreach (nodes[i]) begin
          if (nodes[i] != winner_node) nodes[i].on_receive(winner);
        end
        #(timing.intermission_ns());
        busy_ns += $realtime - current_start_ns;
        busy = 1'b0;
      end
    endtask

    function void wake();
      if (!started || active) return;
      active = 1'b1;
      fork
        serve();
      join_none
    endfunction

    // Start the traffic threads. The bus itself runs only while frames are pending.
    function void start();
      started = 1'b1;
      measure_start_ns = $realtime;
      foreach (nodes[i]) begin
        automatic can_node node = nodes[i];
        fork
          node.run();
        join_none
      end
      wake();
    endfunction
  endclass

endpackage
// verilator lint_on ZERODLY

// CAN side of the testbench, with one handover interface and one bus per channel
module can_bus_harness #(
    parameter int NUM_CAN = 6,
    parameter int ID_W = 29,
    parameter int DLC_W = 4,
    parameter int TAG_W = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [31:0]                      time_ns,

    output logic [NUM_CAN-1:0]               can_rx_valid,
    input  logic [NUM_CAN-1:0]               can_rx_ready,
    output logic [NUM_CAN-1:0]               can_rx_first,
    output logic [NUM_CAN-1:0]               can_rx_last,
    output logic [NUM_CAN-1:0][31:0]         can_rx_data,
    output logic [NUM_CAN-1:0][ID_W-1:0]     can_rx_id,
    output logic [NUM_CAN-1:0]               can_rx_ide,
    output logic [NUM_CAN-1:0]               can_rx_fdf,
    output logic [NUM_CAN-1:0]               can_rx_brs,
    output logic [NUM_CAN-1:0]               can_rx_esi,
    output logic [NUM_CAN-1:0][DLC_W-1:0]    can_rx_dlc,
    output logic [NUM_CAN-1:0][31:0]         can_rx_timestamp,

    input  logic [NUM_CAN-1:0]               can_tx_valid,
    output logic [NUM_CAN-1:0]               can_tx_ready,
    input  logic [NUM_CAN-1:0]               can_tx_first,
    input  logic [NUM_CAN-1:0]               can_tx_last,
    input  logic [NUM_CAN-1:0][31:0]         can_tx_data,
    input  logic [NUM_CAN-1:0][ID_W-1:0]     can_tx_id,
    input  logic [NUM_CAN-1:0]               can_tx_ide,
    input  logic [NUM_CAN-1:0]               can_tx_fdf,
    input  logic [NUM_CAN-1:0]               can_tx_brs,
    input  logic [NUM_CAN-1:0]               can_tx_esi,
    input  logic [NUM_CAN-1:0][DLC_W-1:0]    can_tx_dlc,
    input  logic [NUM_CAN-1:0][TAG_W-1:0]    can_tx_tag,
    output logic [NUM_CAN-1:0]               can_tx_status_valid,
    output logic [NUM_CAN-1:0][TAG_W-1:0]    can_tx_status_tag,
    output logic [NUM_CAN-1:0]               can_tx_status_done,
    input  logic [NUM_CAN-1:0]               can_tx_abort_request
);
  timeunit 1ns; timeprecision 1ps;
  import can_bus_pkg::*;

  virtual can_handover_if vif[NUM_CAN];
  can_bus bus[NUM_CAN];

  for (genvar c = 0; c < NUM_CAN; c++) begin : g_channel
    can_handover_if u_if (.clk(clk));

    assign u_if.rst_n = rst_n;
    assign u_if.time_ns = time_ns;

    assign can_rx_valid[c] = u_if.rx_valid;
    assign u_if.rx_ready = can_rx_ready[c];
    assign can_rx_first[c] = u_if.rx_first;
    assign can_rx_last[c] = u_if.rx_last;
    assign can_rx_data[c] = u_if.rx_data;
    assign can_rx_id[c] = u_if.rx_id;
    assign can_rx_ide[c] = u_if.rx_ide;
    assign can_rx_fdf[c] = u_if.rx_fdf;
    assign can_rx_brs[c] = u_if.rx_brs;
    assign can_rx_esi[c] = u_if.rx_esi;
    assign can_rx_dlc[c] = u_if.rx_dlc;
    assign can_rx_timestamp[c] = u_if.rx_timestamp;

    assign u_if.tx_valid = can_tx_valid[c];
    assign can_tx_ready[c] = u_if.tx_ready;
    assign u_if.tx_first = can_tx_first[c];
    assign u_if.tx_last = can_tx_last[c];
    assign u_if.tx_data = can_tx_data[c];
    assign u_if.tx_id = can_tx_id[c];
    assign u_if.tx_ide = can_tx_ide[c];
    assign u_if.tx_fdf = can_tx_fdf[c];
    assign u_if.tx_brs = can_tx_brs[c];
    assign u_if.tx_esi = can_tx_esi[c];
    assign u_if.tx_dlc = can_tx_dlc[c];
    assign u_if.tx_tag = can_tx_tag[c];
    assign can_tx_status_valid[c] = u_if.tx_status_valid;
    assign can_tx_status_tag[c] = u_if.tx_status_tag;
    assign can_tx_status_done[c] = u_if.tx_status_done;
    assign u_if.tx_abort_request = can_tx_abort_request[c];

    initial vif[c] = u_if;
  end

  // Build one bus with its controller per channel. The test adds nodes and calls start.
  function automatic void build(int unsigned seed);
    for (int c = 0; c < NUM_CAN; c++) begin
      bus[c] = new(c, seed + 32'(c) * 32'd7919);
      void'(bus[c].add_controller(vif[c], seed ^ (32'(c) << 20)));
    end
  endfunction

endmodule
