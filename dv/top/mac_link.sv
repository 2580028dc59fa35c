// MAC merge and link models

package eth_types_pkg;
  timeunit 1ns; timeprecision 1ps;

  localparam real BYTE_NS = 8.0;
  localparam int HEADER_BYTES = 8;
  localparam int FCS_BYTES = 4;
  localparam int GAP_BYTES = 12;
  localparam int MIN_FRAME_BYTES = 60;
  localparam int MIN_FRAGMENT_BYTES = 60;
  localparam int MIN_REMAINDER_BYTES = 60;

  typedef class eth_frame;

  // One mPacket on the wire: an express frame, or a preemptable frame or fragment
  class eth_mpacket;
    bit           express;
    bit           continuation;
    int           fragment_count;
    bit           last_fragment;
    bit           bad;
    byte unsigned data[$];
    real          start_ns;
    real          end_ns;
    eth_frame     frame;
  endclass

  // A frame from the destination MAC address to the end of the payload
  class eth_frame;
    byte unsigned data[$];
    int           port;
    bit           express;
    int           serial;
    bit           bad;

    // Transmit client interface
    real          first_ns;
    real          last_ns;
    bit [31:0]    first_block_ns;
    int           reset_epoch;
    bit           aborted;

    // Wire, padded as sent
    byte unsigned wire_data[$];
    real          wire_start_ns;
    real          wire_end_ns;
    int           fragments;
    eth_mpacket   mpackets[$];
    int           pcap_number;

    // Link and receive client interface
    string        fate = "";
    int           copy_index;
    real          arrival_ns;
    real          rx_first_ns;
    real          rx_last_ns;
    bit [31:0]    rx_block_ns;
    bit           discarded_by_reset;
    bit           cut_by_reset;

    function eth_frame copy();
      eth_frame other = new();
      other.data = data;
      other.port = port;
      other.express = express;
      other.serial = serial;
      other.bad = bad;
      other.first_ns = first_ns;
      other.last_ns = last_ns;
      other.first_block_ns = first_block_ns;
      other.wire_data = wire_data;
      other.wire_start_ns = wire_start_ns;
      other.wire_end_ns = wire_end_ns;
      other.fragments = fragments;
      other.mpackets = mpackets;
      return other;
    endfunction

    // Wire time of an unfragmented frame with preamble, FCS and gap
    function real wire_ns();
      int bytes = (data.size() < MIN_FRAME_BYTES) ? MIN_FRAME_BYTES : data.size();
      return (HEADER_BYTES + bytes + FCS_BYTES + GAP_BYTES) * BYTE_NS;
    endfunction
  endclass

  typedef struct {
    real rise_ns;
    real idle_ns;
    bit  cut;
  } hold_record_t;

  typedef struct {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        last;
    logic        user;
    real         not_before_ns;
    int          serial;
  } eth_rx_beat_t;

  typedef struct {
    int          serial;
    int          lane;
    bit          first;
    bit          last;
    bit          discarded;
    real         sim_ns;
    logic [31:0] block_ns;
    int          reset_epoch;
  } eth_rx_taken_t;

  // Called by the port interface on the clock, so that no thread waits on it
  virtual class eth_port_listener;
    virtual function void mpacket_done(eth_mpacket packet);
    endfunction

    virtual function void receive_taken(eth_rx_taken_t taken);
    endfunction
  endclass

endpackage

// Pins of one Ethernet port with the MAC merge transmit model and the receive drivers
interface eth_port_if (
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;
  import eth_types_pkg::*;

  typedef enum {
    W_IDLE,
    W_HEADER,
    W_DATA,
    W_PAD,
    W_CRC,
    W_GAP
  } wire_state_e;

  localparam int EXPRESS = 0;
  localparam int PREEMPT = 1;

  logic        rst_n;
  logic [31:0] time_ns;

  logic [31:0] tx_express_tdata;
  logic [3:0]  tx_express_tkeep;
  logic        tx_express_tlast;
  logic        tx_express_tvalid;
  logic        tx_express_tready;
  logic [31:0] tx_preempt_tdata;
  logic [3:0]  tx_preempt_tkeep;
  logic        tx_preempt_tlast;
  logic        tx_preempt_tvalid;
  logic        tx_preempt_tready;
  logic        hold_request;

  logic [31:0] rx_express_tdata;
  logic [3:0]  rx_express_tkeep;
  logic        rx_express_tlast;
  logic        rx_express_tuser;
  logic        rx_express_tvalid;
  logic        rx_express_tready;
  logic [31:0] rx_preempt_tdata;
  logic [3:0]  rx_preempt_tkeep;
  logic        rx_preempt_tlast;
  logic        rx_preempt_tuser;
  logic        rx_preempt_tvalid;
  logic        rx_preempt_tready;

  // Settings
  int          stall_percent[2] = '{0, 0};
  int          fifo_bytes = 64;
  int          rx_gap_percent = 0;
  bit          check_protocol = 1'b1;

  // Transmit side state
  logic [31:0] tx_tdata_view[2];
  logic [3:0]  tx_tkeep_view[2];
  logic        tx_tlast_view[2];
  logic        tx_tvalid_view[2];
  logic        tx_tready_drive[2] = '{1'b0, 1'b0};

  eth_frame     open_frame[2];
  eth_frame     frames_waiting[2][$];
  byte unsigned fifo_data[2][$];
  bit           fifo_last[2][$];
  hold_record_t hold_log[$];
  eth_port_listener listener;
  int           tx_serial = 0;
  int           protocol_errors = 0;
  int           underruns = 0;

  wire_state_e  wire_state = W_IDLE;
  int           wire_lane;
  eth_mpacket   packet;
  int           header_left;
  int           pad_left;
  int           crc_left;
  int           gap_left;
  int           fragment_bytes;
  int           lane_frame_bytes[2] = '{0, 0};
  bit           preempt_open = 1'b0;
  int           next_fragment_count = 0;
  bit           gap_after_preempt = 1'b0;
  bit           underrun_reported = 1'b0;
  real          wire_budget = 0.0;
  real          last_edge_ns = -1.0;
  bit           hold_active = 1'b0;
  bit           hold_measuring = 1'b0;
  hold_record_t hold_current;
  int           reset_epoch = 0;
  bit           reset_seen = 1'b0;
  bit [31:0]    stall_state = 32'h2545_F491;

  // Receive side state
  logic [31:0]  rx_tdata_drive[2] = '{32'h0, 32'h0};
  logic [3:0]   rx_tkeep_drive[2] = '{4'h0, 4'h0};
  logic         rx_tlast_drive[2] = '{1'b0, 1'b0};
  logic         rx_tuser_drive[2] = '{1'b0, 1'b0};
  logic         rx_tvalid_drive[2] = '{1'b0, 1'b0};
  logic         rx_tready_view[2];
  eth_rx_beat_t rx_queue[2][$];
  bit           rx_synced[2] = '{1'b0, 1'b0};
  bit           rx_in_frame[2] = '{1'b0, 1'b0};

  assign tx_tdata_view[EXPRESS] = tx_express_tdata;
  assign tx_tkeep_view[EXPRESS] = tx_express_tkeep;
  assign tx_tlast_view[EXPRESS] = tx_express_tlast;
  assign tx_tvalid_view[EXPRESS] = tx_express_tvalid;
  assign tx_express_tready = tx_tready_drive[EXPRESS];
  assign tx_tdata_view[PREEMPT] = tx_preempt_tdata;
  assign tx_tkeep_view[PREEMPT] = tx_preempt_tkeep;
  assign tx_tlast_view[PREEMPT] = tx_preempt_tlast;
  assign tx_tvalid_view[PREEMPT] = tx_preempt_tvalid;
  assign tx_preempt_tready = tx_tready_drive[PREEMPT];

  assign rx_express_tdata = rx_tdata_drive[EXPRESS];
  assign rx_express_tkeep = rx_tkeep_drive[EXPRESS];
  assign rx_express_tlast = rx_tlast_drive[EXPRESS];
  assign rx_express_tuser = rx_tuser_drive[EXPRESS];
  assign rx_express_tvalid = rx_tvalid_drive[EXPRESS];
  assign rx_tready_view[EXPRESS] = rx_express_tready;
  assign rx_preempt_tdata = rx_tdata_drive[PREEMPT];
  assign rx_preempt_tkeep = rx_tkeep_drive[PREEMPT];
  assign rx_preempt_tlast = rx_tlast_drive[PREEMPT];
  assign rx_preempt_tuser = rx_tuser_drive[PREEMPT];
  assign rx_preempt_tvalid = rx_tvalid_drive[PREEMPT];
  assign rx_tready_view[PREEMPT] = rx_preempt_tready;

  function automatic bit roll(int percent);
    if (percent <= 0) return 1'b1;
    stall_state ^= stall_state << 13;
    stall_state ^= stall_state >> 17;
    stall_state ^= stall_state << 5;
    return (stall_state % 100) >= percent;
  endfunction

  function automatic string lane_name(int lane);
    return (lane == EXPRESS) ? "express" : "preemptable";
  endfunction

  function automatic void protocol_error(string what);
    protocol_errors++;
    $display("ERROR eth port: %s at %0t", what, $realtime);
  endfunction

  // Take one client beat into the lane's FIFO
  function automatic void capture(int lane, real now);
    int bytes;
    if (open_frame[lane] == null) begin
      open_frame[lane] = new();
      open_frame[lane].express = (lane == EXPRESS);
      open_frame[lane].serial = tx_serial++;
      open_frame[lane].first_ns = now;
      open_frame[lane].first_block_ns = time_ns;
      open_frame[lane].reset_epoch = reset_epoch;
      frames_waiting[lane].push_back(open_frame[lane]);
    end
    if (tx_tlast_view[lane] !== 1'b1 && tx_tkeep_view[lane] !== 4'hF) begin
      protocol_error($sformatf("%s tkeep %b on a beat that is not the last", lane_name(lane), tx_tkeep_view[lane]));
    end
    bytes = 0;
    for (int j = 0; j < 4; j++) begin
      if (tx_tkeep_view[lane][j] === 1'b1) begin
        if (bytes != j) protocol_error($sformatf("%s tkeep %b has a hole", lane_name(lane), tx_tkeep_view[lane]));
        bytes++;
        open_frame[lane].data.push_back(tx_tdata_view[lane][8*j+:8]);
        fifo_data[lane].push_back(tx_tdata_view[lane][8*j+:8]);
        fifo_last[lane].push_back(1'b0);
      end
    end
    if (bytes == 0) protocol_error($sformatf("%s beat with tkeep 0", lane_name(lane)));
    if (tx_tlast_view[lane] === 1'b1) begin
      if (fifo_last[lane].size() > 0) fifo_last[lane][fifo_last[lane].size()-1] = 1'b1;
      open_frame[lane].last_ns = now;
      open_frame[lane] = null;
    end
  endfunction

  // A reset ends the frame on a lane as an aborted one
  function automatic void abort_open(int lane);
    if (open_frame[lane] == null) return;
    open_frame[lane].aborted = 1'b1;
    open_frame[lane].bad = 1'b1;
    if (fifo_last[lane].size() > 0) fifo_last[lane][fifo_last[lane].size()-1] = 1'b1;
    open_frame[lane] = null;
  endfunction

  // True when at least count bytes of the preemptable frame are still to be sent
  function automatic bit remaining_at_least(int count);
    for (int i = 0; i < fifo_data[PREEMPT].size() && i < count; i++) begin
      if (fifo_last[PREEMPT][i]) return (i + 1 >= count);
    end
    return fifo_data[PREEMPT].size() >= count;
  endfunction

  function automatic void start_packet(int lane, real now);
    packet = new();
    packet.express = (lane == EXPRESS);
    packet.continuation = (lane == PREEMPT) && preempt_open;
    packet.fragment_count = packet.continuation ? next_fragment_count : 0;
    packet.frame = frames_waiting[lane][0];
    packet.start_ns = now;
    if (!packet.continuation) begin
      lane_frame_bytes[lane] = 0;
      if (lane == PREEMPT) next_fragment_count = 0;
    end
    wire_lane = lane;
    fragment_bytes = 0;
    header_left = HEADER_BYTES;
    wire_state = W_HEADER;
  endfunction

  function automatic void finish_packet(real now);
    eth_frame frame = packet.frame;
    packet.end_ns = now;
    if (frame.mpackets.size() == 0) frame.wire_start_ns = packet.start_ns;
    frame.mpackets.push_back(packet);
    frame.fragments++;
    if (packet.last_fragment) begin
      frame.wire_end_ns = now;
      void'(frames_waiting[wire_lane].pop_front());
      if (wire_lane == PREEMPT) preempt_open = 1'b0;
    end else begin
      preempt_open = 1'b1;
      if (packet.continuation) next_fragment_count = (next_fragment_count + 1) % 4;
      if (hold_measuring) hold_current.cut = 1'b1;
    end
    if (listener != null) listener.mpacket_done(packet);
    gap_after_preempt = (wire_lane == PREEMPT);
    gap_left = GAP_BYTES;
    wire_state = W_GAP;
  endfunction

  function automatic void crc_byte(real now);
    crc_left--;
    if (crc_left == 0) finish_packet(now);
  endfunction

  // Advance the wire by one byte time
  function automatic void wire_byte(real now);
    case (wire_state)
      W_IDLE: begin
        if (fifo_data[EXPRESS].size() > 0) begin
          start_packet(EXPRESS, now);
        end else if (fifo_data[PREEMPT].size() > 0 && !hold_active) begin
          start_packet(PREEMPT, now);
        end else begin
          return;
        end
        header_left--;
      end
      W_HEADER: begin
        header_left--;
      end
      W_DATA: begin
        bit last;
        // A preemptable fragment is cut only after MIN_FRAGMENT_BYTES of it and with
        // MIN_REMAINDER_BYTES of the frame left, so both mPackets reach 64 bytes with their CRC.
        if (wire_lane == PREEMPT && (fifo_data[EXPRESS].size() > 0 || hold_active)
            && fragment_bytes >= MIN_FRAGMENT_BYTES && remaining_at_least(MIN_REMAINDER_BYTES)) begin
          packet.last_fragment = 1'b0;
          crc_left = FCS_BYTES;
          wire_state = W_CRC;
          crc_byte(now);
          return;
        end
        if (fifo_data[wire_lane].size() == 0) begin
          if (packet.frame.aborted) begin
            packet.last_fragment = 1'b1;
            packet.bad = 1'b1;
            crc_left = FCS_BYTES;
            wire_state = W_CRC;
            crc_byte(now);
          end else begin
            underruns++;
            if (!underrun_reported && rst_n === 1'b1) begin
              protocol_error($sformatf("%s frame ran dry in mid-frame", lane_name(wire_lane)));
              underrun_reported = 1'b1;
            end
          end
          return;
        end
        packet.data.push_back(fifo_data[wire_lane].pop_front());
        last = fifo_last[wire_lane].pop_front();
        fragment_bytes++;
        lane_frame_bytes[wire_lane]++;
        if (last) begin
          packet.last_fragment = 1'b1;
          packet.bad = packet.frame.aborted;
          if (lane_frame_bytes[wire_lane] < MIN_FRAME_BYTES) begin
            pad_left = MIN_FRAME_BYTES - lane_frame_bytes[wire_lane];
            wire_state = W_PAD;
          end else begin
            crc_left = FCS_BYTES;
            wire_state = W_CRC;
          end
        end
        return;
      end
      W_PAD: begin
        packet.data.push_back(8'h00);
        pad_left--;
        if (pad_left == 0) begin
          crc_left = FCS_BYTES;
          wire_state = W_CRC;
        end
        return;
      end
      W_CRC: begin
        crc_byte(now);
        return;
      end
      W_GAP: begin
        gap_left--;
        if (gap_left == 0) wire_state = W_IDLE;
        return;
      end
      default: ;
    endcase
    if (wire_state == W_HEADER && header_left == 0) wire_state = W_DATA;
  endfunction

  function automatic bit preempt_busy();
    if (wire_state == W_GAP) return gap_after_preempt;
    if (wire_state == W_IDLE) return 1'b0;
    return wire_lane == PREEMPT;
  endfunction

  // Count resets
  always @(posedge clk) begin
    if (rst_n === 1'b0 && !reset_seen) reset_epoch <= reset_epoch + 1;
    reset_seen <= (rst_n === 1'b0);
  end

  // Transmit client side, MAC merge and wire
  always @(posedge clk) begin
    real now;
    bit hold_now;
    now = $realtime;

    for (int lane = 0; lane < 2; lane++) begin
      if (tx_tvalid_view[lane] === 1'b1 || open_frame[lane] != null) begin
        if (check_protocol && rst_n === 1'b1 && open_frame[lane] != null && tx_tready_drive[lane] === 1'b1
            && tx_tvalid_view[lane] !== 1'b1) begin
          protocol_error($sformatf("%s tvalid dropped in mid-frame while tready was high", lane_name(lane)));
        end
        if (tx_tvalid_view[lane] === 1'b1 && tx_tready_drive[lane] === 1'b1) capture(lane, now);
        if (rst_n === 1'b0) abort_open(lane);
      end
    end

    // An idle wire starts its next mPacket on the next byte time
    if (wire_state == W_IDLE && fifo_data[EXPRESS].size() == 0 && fifo_data[PREEMPT].size() == 0) begin
      wire_budget = 0.0;
    end else if (last_edge_ns >= 0.0) begin
      wire_budget += now - last_edge_ns;
      while (wire_budget >= BYTE_NS) begin
        wire_budget -= BYTE_NS;
        wire_byte(now);
      end
    end
    last_edge_ns = now;

    // Measure hold to a wire free of preemptable traffic
    hold_now = (hold_request === 1'b1);
    if (hold_now && !hold_active) begin
      hold_current.rise_ns = now;
      hold_current.idle_ns = 0.0;
      hold_current.cut = 1'b0;
      hold_measuring = 1'b1;
    end
    hold_active = hold_now;
    if (hold_measuring) begin
      if (!preempt_busy()) begin
        hold_current.idle_ns = now - hold_current.rise_ns;
        hold_log.push_back(hold_current);
        hold_measuring = 1'b0;
      end else if (!hold_active) begin
        hold_current.idle_ns = -1.0;
        hold_log.push_back(hold_current);
        hold_measuring = 1'b0;
      end
    end

    for (int lane = 0; lane < 2; lane++) begin
      tx_tready_drive[lane] <= (fifo_data[lane].size() + 4 <= fifo_bytes) && roll(stall_percent[lane]);
    end
  end

  // Receive drivers, paced by each beat's arrival time
  always @(posedge clk) begin
    real now;
    now = $realtime;
    for (int lane = 0; lane < 2; lane++) begin
      bit moved;
      if (rst_n === 1'b0) rx_synced[lane] = 1'b0;
      if (rx_tvalid_drive[lane] !== 1'b1 && rx_queue[lane].size() == 0) continue;
      moved = (rx_tvalid_drive[lane] === 1'b1) && (rx_tready_view[lane] === 1'b1) && (rst_n === 1'b1);
      if (check_protocol && rst_n === 1'b1 && rx_synced[lane] && rx_tready_view[lane] !== 1'b1) begin
        protocol_error($sformatf("%s receive tready low after the first frame end", lane_name(lane)));
      end
      if (moved) begin
        eth_rx_taken_t taken;
        taken.serial = rx_queue[lane][0].serial;
        taken.lane = lane;
        taken.first = !rx_in_frame[lane];
        taken.last = rx_queue[lane][0].last;
        taken.discarded = !rx_synced[lane];
        taken.sim_ns = now;
        taken.block_ns = time_ns;
        taken.reset_epoch = reset_epoch;
        rx_in_frame[lane] = !rx_queue[lane][0].last;
        if (rx_queue[lane][0].last) rx_synced[lane] = 1'b1;
        void'(rx_queue[lane].pop_front());
        if (listener != null) listener.receive_taken(taken);
      end
      if (moved || rx_tvalid_drive[lane] !== 1'b1) begin
        if (rx_queue[lane].size() > 0 && now >= rx_queue[lane][0].not_before_ns && roll(rx_gap_percent)) begin
          rx_tvalid_drive[lane] <= 1'b1;
          rx_tdata_drive[lane] <= rx_queue[lane][0].data;
          rx_tkeep_drive[lane] <= rx_queue[lane][0].keep;
          rx_tlast_drive[lane] <= rx_queue[lane][0].last;
          rx_tuser_drive[lane] <= rx_queue[lane][0].user;
        end else begin
          rx_tvalid_drive[lane] <= 1'b0;
        end
      end
    end
  end

endinterface

package eth_link_pkg;
  timeunit 1ns; timeprecision 1ps;
  import eth_types_pkg::*;
  import pcap_pkg::*;

  // Seeded generator, one per use, so that fates do not depend on thread order
  class eth_random;
    bit [63:0] state;

    function new(int unsigned seed);
      state = {32'h6A09E667, seed} ^ 64'hBB67AE8584CAA73B;
      if (state == 0) state = 64'd1;
      repeat (4) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    function bit chance(real probability);
      return uniform() < probability;
    endfunction
  endclass

  virtual class eth_sink;
    pure virtual function void put(eth_frame frame);
  endclass

  // Keeps what a link delivers when no port is behind it
  class eth_collector extends eth_sink;
    eth_frame frames[$];

    virtual function void put(eth_frame frame);
      frames.push_back(frame);
    endfunction
  endclass

  typedef class eth_port;

  // One direction of a link, with delay, loss, duplication, MAC errors and outages
  class eth_link extends eth_sink;
    string       name;
    real         delay_ns;
    real         loss_probability;
    real         duplicate_probability;
    real         error_probability;
    real         outage_start_ns[$];
    real         outage_end_ns[$];
    eth_random   loss_random;
    eth_random   duplicate_random;
    eth_random   error_random;
    eth_port     destination;
    eth_sink     destination_sink;

    eth_frame    log[$];
    int          frames_in;
    int          lost;
    int          outage_lost;
    int          duplicated;
    int          errored;
    int          delivered;

    function new(string name, int unsigned seed);
      this.name = name;
      loss_random = new(seed);
      duplicate_random = new(seed ^ 32'h3C6EF372);
      error_random = new(seed ^ 32'hA54FF53A);
    endfunction

    function void add_outage(real start_ns, real end_ns);
      outage_start_ns.push_back(start_ns);
      outage_end_ns.push_back(end_ns);
    endfunction

    function bit in_outage(real time_ns);
      foreach (outage_start_ns[i]) begin
        if (time_ns >= outage_start_ns[i] && time_ns < outage_end_ns[i]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Fates are drawn for every frame so that each stream stays the same whatever the others decide
    virtual function void put(eth_frame frame);
      bit lose = loss_random.chance(loss_probability);
      bit duplicate = duplicate_random.chance(duplicate_probability);
      int copies;
      bit timed = frame.wire_end_ns > 0.0;
      real start_ns = timed ? frame.wire_start_ns : $realtime;
      real span_ns = timed ? frame.wire_end_ns - frame.wire_start_ns + GAP_BYTES * BYTE_NS : frame.wire_ns();
      frames_in++;
      frame.fate = "delivered";
      if (in_outage(start_ns)) begin
        frame.fate = "outage";
        outage_lost++;
        log.push_back(frame);
        return;
      end
      if (lose) begin
        frame.fate = "lost";
        lost++;
        log.push_back(frame);
        return;
      end
      copies = duplicate ? 2 : 1;
      if (duplicate) begin
        frame.fate = "duplicated";
        duplicated++;
      end
      log.push_back(frame);
      for (int copy_index = 0; copy_index < copies; copy_index++) begin
        eth_frame delivered_frame = frame.copy();
        delivered_frame.copy_index = copy_index;
        delivered_frame.fate = frame.fate;
        delivered_frame.bad = frame.bad || error_random.chance(error_probability);
        if (delivered_frame.bad) errored++;
        delivered_frame.arrival_ns = start_ns + delay_ns + copy_index * span_ns;
        delivered++;
        deliver(delivered_frame, start_ns, delivered_frame.arrival_ns);
      end
    endfunction

    virtual function void deliver(eth_frame frame, real sent_ns, real arrival_ns);
      if (destination != null) destination.drive_at(frame, sent_ns, arrival_ns);
      if (destination_sink != null) destination_sink.put(frame);
    endfunction

    function real loss_rate();
      return frames_in == 0 ? 0.0 : real'(lost) / frames_in;
    endfunction

    function real duplicate_rate();
      return frames_in == 0 ? 0.0 : real'(duplicated) / frames_in;
    endfunction
  endclass

  // One port, with the frames the block sends rebuilt from the wire and the frames driven into it
  class eth_port extends eth_port_listener;
    int                  index;
    string               name;
    virtual eth_port_if  vif;
    eth_sink             sinks[$];
    mailbox #(eth_frame) sent_mailbox;

    eth_frame            sent[$];
    eth_frame            received[$];
    int                  reassembly_errors;

    // Reassembly of preemptable fragments
    real                 line_free_ns[2];
    eth_frame            reassembly_frame;
    byte unsigned        reassembly_data[$];
    int                  reassembly_count;

    // Capture
    pcap_writer          pcap;
    expectation_writer   expected;
    frame_fields         auto_rows[int];
    frame_fields         model_rows[int];
    string               pcap_path;
    string               expected_path;

    function new(int index, virtual eth_port_if vif);
      this.index = index;
      this.vif = vif;
      vif.listener = this;
      name = (index == 0) ? "port_a" : (index == 1) ? "port_b" : $sformatf("port_%0d", index);
    endfunction

    function void set_stall(int express_percent, int preempt_percent);
      vif.stall_percent[0] = express_percent;
      vif.stall_percent[1] = preempt_percent;
    endfunction

    function void reassembly_error(string what);
      reassembly_errors++;
      $display("ERROR %s reassembly: %s at %0t", name, what, $realtime);
    endfunction

    // Rebuild frames from mPackets as a receiving MAC merge sublayer would
    virtual function void mpacket_done(eth_mpacket packet);
      eth_frame frame = packet.frame;
      if (packet.express) begin
        frame.wire_data = packet.data;
        complete(frame, packet.bad);
        return;
      end
      if (!packet.continuation) begin
        if (reassembly_frame != null) reassembly_error("new preemptable frame before the last fragment of the previous one");
        reassembly_frame = frame;
        reassembly_data = packet.data;
        reassembly_count = 0;
      end else begin
        if (reassembly_frame == null || reassembly_frame != frame) begin
          reassembly_error("continuation fragment without its start");
          return;
        end
        if (packet.fragment_count != reassembly_count) begin
          reassembly_error($sformatf("fragment count %0d, expected %0d", packet.fragment_count, reassembly_count));
        end
        reassembly_count = (reassembly_count + 1) % 4;
        foreach (packet.data[i]) reassembly_data.push_back(packet.data[i]);
      end
      if (packet.last_fragment) begin
        frame.wire_data = reassembly_data;
        reassembly_frame = null;
        complete(frame, packet.bad);
      end
    endfunction

    function void complete(eth_frame frame, bit bad);
      int expected_size = (frame.data.size() < MIN_FRAME_BYTES) ? MIN_FRAME_BYTES : frame.data.size();
      frame.port = index;
      frame.bad = bad;
      if (!bad) begin
        if (frame.wire_data.size() != expected_size) begin
          reassembly_error($sformatf("frame %0d is %0d bytes on the wire, %0d at the client", frame.serial,
                                     frame.wire_data.size(), frame.data.size()));
        end else begin
          foreach (frame.wire_data[i]) begin
            byte unsigned want = (i < frame.data.size()) ? frame.data[i] : 8'h00;
            if (frame.wire_data[i] != want) begin
              reassembly_error($sformatf("frame %0d differs at byte %0d", frame.serial, i));
              break;
            end
          end
        end
      end
      // A frame cut by a reset leaves the MAC with a bad FCS and is not captured
      sent.push_back(frame);
      if (pcap != null && !bad) write_capture(frame);
      foreach (sinks[i]) sinks[i].put(frame);
      if (sent_mailbox != null) void'(sent_mailbox.try_put(frame));
    endfunction

    virtual function void receive_taken(eth_rx_taken_t taken);
      eth_frame frame = received[taken.serial];
      if (taken.first) begin
        frame.rx_first_ns = taken.sim_ns;
        frame.reset_epoch = taken.reset_epoch;
      end
      if (taken.last) begin
        frame.rx_last_ns = taken.sim_ns;
        frame.rx_block_ns = taken.block_ns;
        frame.discarded_by_reset = taken.discarded;
        frame.cut_by_reset = (taken.reset_epoch != frame.reset_epoch);
      end
    endfunction

    // Queue a frame's beats on a receive interface, each beat no earlier than its bytes arrive
    function void push_beats(eth_frame frame, real byte_ready_ns[$], int skip_bytes);
      int lane = frame.express ? 0 : 1;
      byte unsigned bytes[$] = (frame.wire_data.size() > 0) ? frame.wire_data : frame.data;
      frame.port = index;
      frame.serial = received.size();
      received.push_back(frame);
      for (int offset = skip_bytes; offset < bytes.size(); offset += 4) begin
        eth_rx_beat_t beat;
        int last_byte;
        beat.data = '0;
        beat.keep = '0;
        for (int j = 0; j < 4 && offset + j < bytes.size(); j++) begin
          beat.data[8*j+:8] = bytes[offset+j];
          beat.keep[j] = 1'b1;
        end
        beat.last = (offset + 4 >= bytes.size());
        beat.user = beat.last && frame.bad;
        last_byte = (offset + 3 < bytes.size()) ? offset + 3 : bytes.size() - 1;
        beat.not_before_ns = byte_ready_ns[last_byte] + (beat.last ? FCS_BYTES * BYTE_NS : 0.0);
        beat.serial = frame.serial;
        vif.rx_queue[lane].push_back(beat);
      end
    endfunction

    // Deliver a frame that left its sender at sent_ns and arrives arrival_ns later than that
    function void drive_at(eth_frame frame, real sent_ns, real arrival_ns);
      real ready_ns[$];
      byte unsigned bytes[$] = (frame.wire_data.size() > 0) ? frame.wire_data : frame.data;
      if (frame.mpackets.size() > 0) begin
        real shift = arrival_ns - sent_ns;
        foreach (frame.mpackets[m]) begin
          foreach (frame.mpackets[m].data[k]) begin
            ready_ns.push_back(frame.mpackets[m].start_ns + shift + (HEADER_BYTES + k + 1) * BYTE_NS);
          end
        end
      end
      while (ready_ns.size() < bytes.size()) begin
        ready_ns.push_back(arrival_ns + (HEADER_BYTES + ready_ns.size() + 1) * BYTE_NS);
      end
      push_beats(frame, ready_ns, 0);
    endfunction

    // Drive raw bytes at line rate, after the frames already driven on the same interface
    function eth_frame drive_bytes(byte unsigned data[$], bit express, bit bad);
      eth_frame frame = new();
      int lane = express ? 0 : 1;
      real start_ns = ($realtime > line_free_ns[lane]) ? $realtime : line_free_ns[lane];
      frame.data = data;
      frame.express = express;
      frame.bad = bad;
      line_free_ns[lane] = start_ns + frame.wire_ns();
      drive_at(frame, start_ns, start_ns);
      return frame;
    endfunction

    // Drive every frame of an ingress case on the interface its expectation names
    function void drive_case(ingress_case loaded, ref eth_frame driven[$]);
      foreach (loaded.frames[i]) begin
        case_frame frame = loaded.frames[i];
        driven.push_back(drive_bytes(frame.data, frame.interface_name != "preempt", frame.bad));
      end
    endfunction

    // Drive only the tail of a frame, as a MAC that resumes in mid-frame after a reset
    function eth_frame drive_tail(byte unsigned data[$], bit express, int skip_bytes);
      eth_frame frame = new();
      real ready_ns[$];
      frame.data = data;
      frame.express = express;
      foreach (data[i]) ready_ns.push_back($realtime);
      push_beats(frame, ready_ns, skip_bytes - skip_bytes % 4);
      return frame;
    endfunction

    // Write every frame the port sends to <outdir>/<port>.pcap
    function bit start_capture(string outdir);
      pcap_path = {outdir, "/", name, ".pcap"};
      expected_path = {outdir, "/", name, ".expected.csv"};
      pcap = new();
      expected = new();
      if (!pcap.open(pcap_path)) return 1'b0;
      if (!expected.open(expected_path)) return 1'b0;
      return 1'b1;
    endfunction

    // Expected fields are read from the frame itself unless the reference model gives them
    function void write_capture(eth_frame frame);
      frame_fields fields = new();
      frame.pcap_number = pcap.write(frame.wire_data, longint'(frame.first_block_ns));
      fields.frame = frame.pcap_number;
      fields.parse(frame.wire_data);
      auto_rows[fields.frame] = fields;
    endfunction

    // Expected fields from the reference model for one frame number. Once one is given, every
    // frame of the capture needs one.
    function void expect_fields(frame_fields fields);
      model_rows[fields.frame] = fields;
    endfunction

    // Close the capture, check it with tshark and return the script's status
    function int finish_capture();
      if (pcap == null) begin
        $display("ERROR %s: no capture was started", name);
        return 1;
      end
      for (int number = 1; number <= pcap.frames; number++) begin
        frame_fields fields;
        if (model_rows.size() == 0) begin
          fields = auto_rows[number];
        end else if (model_rows.exists(number)) begin
          fields = model_rows[number];
        end else begin
          fields = new();
          fields.frame = number;
        end
        expected.add(fields);
      end
      pcap.close();
      expected.close();
      $display("%s: %0d frames captured in %s", name, pcap.frames, pcap_path);
      return decode_check(pcap_path, expected_path);
    endfunction

    function int hold_count();
      return vif.hold_log.size();
    endfunction

    function hold_record_t hold_record(int index);
      return vif.hold_log[index];
    endfunction
  endclass

endpackage

// Ethernet side of the testbench, with one port interface and model per port
module eth_harness #(
    parameter int NUM_PORTS = 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [31:0]                  time_ns,

    input  logic [NUM_PORTS-1:0][31:0]   eth_tx_express_tdata,
    input  logic [NUM_PORTS-1:0][3:0]    eth_tx_express_tkeep,
    input  logic [NUM_PORTS-1:0]         eth_tx_express_tlast,
    input  logic [NUM_PORTS-1:0]         eth_tx_express_tvalid,
    output logic [NUM_PORTS-1:0]         eth_tx_express_tready,

    input  logic [NUM_PORTS-1:0][31:0]   eth_tx_preempt_tdata,
    input  logic [NUM_PORTS-1:0][3:0]    eth_tx_preempt_tkeep,
    input  logic [NUM_PORTS-1:0]         eth_tx_preempt_tlast,
    input  logic [NUM_PORTS-1:0]         eth_tx_preempt_tvalid,
    output logic [NUM_PORTS-1:0]         eth_tx_preempt_tready,

    output logic [NUM_PORTS-1:0][31:0]   eth_rx_express_tdata,
    output logic [NUM_PORTS-1:0][3:0]    eth_rx_express_tkeep,
    output logic [NUM_PORTS-1:0]         eth_rx_express_tlast,
    output logic [NUM_PORTS-1:0]         eth_rx_express_tuser,
    output logic [NUM_PORTS-1:0]         eth_rx_express_tvalid,
    input  logic [NUM_PORTS-1:0]         eth_rx_express_tready,

    output logic [NUM_PORTS-1:0][31:0]   eth_rx_preempt_tdata,
    output logic [NUM_PORTS-1:0][3:0]    eth_rx_preempt_tkeep,
    output logic [NUM_PORTS-1:0]         eth_rx_preempt_tlast,
    output logic [NUM_PORTS-1:0]         eth_rx_preempt_tuser,
    output logic [NUM_PORTS-1:0]         eth_rx_preempt_tvalid,
    input  logic [NUM_PORTS-1:0]         eth_rx_preempt_tready,

    input  logic [NUM_PORTS-1:0]         eth_hold_request
);
  timeunit 1ns; timeprecision 1ps;
  import eth_link_pkg::*;

  virtual eth_port_if vif[NUM_PORTS];
  eth_port port[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    eth_port_if u_if (.clk(clk));

    assign u_if.rst_n = rst_n;
    assign u_if.time_ns = time_ns;

    assign u_if.tx_express_tdata = eth_tx_express_tdata[p];
    assign u_if.tx_express_tkeep = eth_tx_express_tkeep[p];
    assign u_if.tx_express_tlast = eth_tx_express_tlast[p];
    assign u_if.tx_express_tvalid = eth_tx_express_tvalid[p];
    assign eth_tx_express_tready[p] = u_if.tx_express_tready;

    assign u_if.tx_preempt_tdata = eth_tx_preempt_tdata[p];
    assign u_if.tx_preempt_tkeep = eth_tx_preempt_tkeep[p];
    assign u_if.tx_preempt_tlast = eth_tx_preempt_tlast[p];
    assign u_if.tx_preempt_tvalid = eth_tx_preempt_tvalid[p];
    assign eth_tx_preempt_tready[p] = u_if.tx_preempt_tready;

    assign eth_rx_express_tdata[p] = u_if.rx_express_tdata;
    assign eth_rx_express_tkeep[p] = u_if.rx_express_tkeep;
    assign eth_rx_express_tlast[p] = u_if.rx_express_tlast;
    assign eth_rx_express_tuser[p] = u_if.rx_express_tuser;
    assign eth_rx_express_tvalid[p] = u_if.rx_express_tvalid;
    assign u_if.rx_express_tready = eth_rx_express_tready[p];

    assign eth_rx_preempt_tdata[p] = u_if.rx_preempt_tdata;
    assign eth_rx_preempt_tkeep[p] = u_if.rx_preempt_tkeep;
    assign eth_rx_preempt_tlast[p] = u_if.rx_preempt_tlast;
    assign eth_rx_preempt_tuser[p] = u_if.rx_preempt_tuser;
    assign eth_rx_preempt_tvalid[p] = u_if.rx_preempt_tvalid;
    assign u_if.rx_preempt_tready = eth_rx_preempt_tready[p];

    assign u_if.hold_request = eth_hold_request[p];

    initial vif[p] = u_if;
  end

  // Build the port models after time zero
  function automatic void build();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port[p] = new(p, vif[p]);
    end
  endfunction

endmodule
