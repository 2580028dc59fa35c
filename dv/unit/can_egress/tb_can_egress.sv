// CAN egress testbench

module tb;
  import kgw_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int TIME_PER_CLOCK = 3;

  // Queue, key and registers
  localparam int QUEUE_DEPTH = 32;
  localparam int KEY_W = 30;
  localparam int BACKLOG_LIMIT_RESET = 96;
  localparam int REG_CONTROL = 'h000;
  localparam int REG_LATE_COUNT = 'h001;
  localparam int REG_BACKLOG_LIMIT_BASE = 'h008;
  localparam int REG_CHANNEL_STATUS_BASE = 'h010;

  // Clock figures of the backlog
  localparam int EXCHANGE_MARGIN_NS = 256;
  localparam int IDLE_INTAKE_CLOCKS = 7;
  localparam int ENTER_CLOCKS = 4;
  localparam int JOIN_CLOCKS = 15;
  localparam int REFILL_CLOCKS = 6;
  localparam int REFILL_ROW_CLOCKS = 16;
  localparam int EXCHANGE_CLOCKS = 40;
  localparam int OPERATION_CLOCKS = 40;
  localparam int LATE_JOIN_CLOCKS = 95;

  // A channel that held more frames than its queue within this many clocks may still be sorting
  // them. It covers a run of 32 exchanges of 40 clocks, and a frame that waits in the shared intake
  // behind such a run on another channel.
  localparam longint CROWD_CLOCKS = 3000;

  // The shared intake holds a frame while its channel's pipeline serves earlier frames, four clocks
  // each, so a frame can reach its queue well after the seven clocks of an idle intake.
  localparam longint INTAKE_CLOCKS = 32;

  // An offer in the clock after a status reaches the controller model two clocks after it drove the status
  localparam longint FREE_CLOCKS = 2;

  typedef struct {
    int          channel;
    can_header_t header;
    time_t       own_launch;
    time_t       launch;
    bit          local_forward;
    int          cell_count;
    cell_t       cells[3];
    logic [31:0] words[16];
    int          beats;
    longint      tail_cycle;
    bit          arrived;
    bit          delivered;
    bit          dropped;
    bit          in_controller;
    bit          late;
    bit          late_possible;
    longint      intake_deadline;
    bit          reached;
    bit          drop_expected;
    bit          prompt;
    bit          measured;
    longint      due_cycle;
    longint      finished_cycle;
    longint      offer_cycle;
    longint      left_controller_cycle;
  } model_frame_t;

  logic clk;
  logic rst_n;
  logic operational;
  logic init_done;
  int errors;
  int checked;
  string test_name;
  int unsigned seed;
  longint cycle;

  kgw_csr_if csr ();
  kgw_stat_if stat ();
  kgw_time_if time_bus ();
  kgw_fabric_sink_if fabric_in ();
  kgw_buf_if buffer ();

  logic [NUM_CAN-1:0] can_tx_valid;
  logic [NUM_CAN-1:0] can_tx_ready;
  logic [NUM_CAN-1:0] can_tx_first;
  logic [NUM_CAN-1:0] can_tx_last;
  logic [NUM_CAN-1:0][31:0] can_tx_data;
  logic [NUM_CAN-1:0][CAN_ID_W-1:0] can_tx_id;
  logic [NUM_CAN-1:0] can_tx_ide;
  logic [NUM_CAN-1:0] can_tx_fdf;
  logic [NUM_CAN-1:0] can_tx_brs;
  logic [NUM_CAN-1:0] can_tx_esi;
  logic [NUM_CAN-1:0][DLC_W-1:0] can_tx_dlc;
  logic [NUM_CAN-1:0][TX_TAG_W-1:0] can_tx_tag;
  logic [NUM_CAN-1:0] can_tx_status_valid;
  logic [NUM_CAN-1:0][TX_TAG_W-1:0] can_tx_status_tag;
  logic [NUM_CAN-1:0] can_tx_status_done;
  logic [NUM_CAN-1:0] can_tx_abort_request;

  kgw_can_egress u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .csr(csr),
    .stat(stat),
    .time_bus(time_bus),
    .fabric_in(fabric_in),
    .buffer(buffer),
    .can_tx_valid(can_tx_valid),
    .can_tx_ready(can_tx_ready),
    .can_tx_first(can_tx_first),
    .can_tx_last(can_tx_last),
    .can_tx_data(can_tx_data),
    .can_tx_id(can_tx_id),
    .can_tx_ide(can_tx_ide),
    .can_tx_fdf(can_tx_fdf),
    .can_tx_brs(can_tx_brs),
    .can_tx_esi(can_tx_esi),
    .can_tx_dlc(can_tx_dlc),
    .can_tx_tag(can_tx_tag),
    .can_tx_status_valid(can_tx_status_valid),
    .can_tx_status_tag(can_tx_status_tag),
    .can_tx_status_done(can_tx_status_done),
    .can_tx_abort_request(can_tx_abort_request)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Top ANDs every unit's init_done; this unit is alone here
  assign operational = init_done;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: %s", message);
    end
    if (errors > 50) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  // Knobs set by each test
  int fabric_stall_percent;
  int read_stall_percent;
  int free_stall_percent;
  int stat_stall_percent;
  int tx_stall_percent;
  int abort_percent;
  int status_delay_min;
  int status_delay_max;
  bit controller_hold;

  // Time base with a free-running count and a stepping linear view
  time_t now;
  time_t linear;
  time_t now_history[4];
  logic step_pending;
  time_t step_amount;
  time_t count_jump;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now_history[3] <= now_history[2];
    now_history[2] <= now_history[1];
    now_history[1] <= now;
    now <= now + TIME_PER_CLOCK + count_jump;
    if (step_pending) begin
      linear <= linear + TIME_PER_CLOCK + step_amount;
      time_bus.step_valid <= 1'b1;
      time_bus.step_offset <= 64'(signed'(step_amount));
      step_pending <= 1'b0;
    end else begin
      linear <= linear + TIME_PER_CLOCK;
      time_bus.step_valid <= 1'b0;
    end
  end

  assign time_bus.linear_ns = {32'd0, linear};
  assign time_bus.monotonic_ns = now;
  assign time_bus.fraction = '0;
  assign time_bus.seconds = '0;
  assign time_bus.nanos = '0;

  // Model state
  model_frame_t frames[$];
  int send_queue[NUM_VCS][$];
  bit cell_owned[NUM_CELLS];
  logic [CELL_BITS-1:0] cell_data[NUM_CELLS];
  cell_t free_cells[$];
  int stat_count[8][64];
  int expected_aborts[NUM_CAN];
  int expected_stale[NUM_CAN];
  int delivered_total;
  cell_t link_ram[NUM_CELLS];
  longint crowded_cycle[NUM_CAN];
  longint any_crowded_cycle;
  int held_count[NUM_CAN];
  int handovers[NUM_CAN][$];
  bit handover_done[NUM_CAN][$];
  int intake_waiting[$];
  longint intake_free_cycle;
  int last_tail_serial;
  longint channel_busy_cycle[NUM_CAN];
  longint channel_loose_cycle[NUM_CAN];
  longint channel_full_cycle[NUM_CAN];

  // Queue key {base, IDE, extension}
  function automatic logic [KEY_W-1:0] key_of(input can_header_t header);
    if (header.ide) return {header.id[28:18], 1'b1, header.id[17:0]};
    return {header.id[10:0], 1'b0, 18'd0};
  endfunction

  function automatic int payload_beats(input logic [DLC_W-1:0] dlc, input logic fdf);
    return (int'(dlc_to_bytes(dlc, fdf)) + 3) / 4;
  endfunction

  function automatic bit is_held(input int serial);
    return frames[serial].arrived && !frames[serial].dropped && !frames[serial].delivered;
  endfunction

  // Build a frame and its cells, and queue it for sending
  function automatic int make_frame(input int channel, input logic [28:0] id, input bit ide, input bit fdf,
                                    input logic [3:0] dlc, input time_t launch, input bit local_forward);
    model_frame_t frame;
    logic [7:0] bytes[96];
    int length;
    int serial;
    serial = frames.size();
    frame.channel = channel;
    frame.header.id = ide ? id : {18'd0, id[10:0]};
    frame.header.ide = ide;
    frame.header.fdf = fdf;
    frame.header.brs = fdf && ($urandom_range(0, 1) == 1);
    frame.header.esi = 1'b0;
    frame.header.dlc = dlc;
    frame.own_launch = launch;
    frame.launch = launch;
    frame.local_forward = local_forward;
    frame.beats = int'(payload_beats(frame.header.dlc, frame.header.fdf));
    length = 12 + 4 * frame.beats;
    frame.cell_count = (length + 31) / 32;
    for (int i = 0; i < 96; i++) bytes[i] = 8'd0;
    bytes[0] = 8'(length);
    bytes[1] = {3'(channel), ide, fdf, frame.header.brs, 2'b00};
    bytes[2] = {dlc, 4'd0};
    {bytes[4], bytes[5], bytes[6], bytes[7]} = {3'd0, frame.header.id};
    for (int w = 0; w < 16; w++) begin
      frame.words[w] = (w == 0) ? 32'(serial) : $urandom;
      if (w < frame.beats) begin
        for (int b = 0; b < 4; b++) bytes[12 + 4 * w + b] = frame.words[w][8*b +: 8];
      end
    end
    for (int c = 0; c < frame.cell_count; c++) begin
      if (free_cells.size() == 0) begin
        $fatal(1, "testbench ran out of cells");
      end
      frame.cells[c] = free_cells.pop_front();
      for (int b = 0; b < 32; b++) cell_data[frame.cells[c]][8*b +: 8] = bytes[32 * c + b];
      cell_owned[frame.cells[c]] = 1'b1;
    end
    frame.arrived = 0;
    frame.delivered = 0;
    frame.dropped = 0;
    frame.in_controller = 0;
    frame.late = 0;
    frame.late_possible = 0;
    frame.intake_deadline = -1;
    frame.reached = 0;
    frame.drop_expected = 0;
    frame.prompt = 0;
    frame.measured = 0;
    frame.due_cycle = -1;
    frame.finished_cycle = -1;
    frame.offer_cycle = -1;
    frame.left_controller_cycle = -1000;
    frames.push_back(frame);
    send_queue[local_forward ? VC_BEST_EFFORT : VC_SCHEDULED].push_back(serial);
    return serial;
  endfunction

  // Apply the same-key launch rule when the tail is accepted
  // A frame takes the later of its own launch and that of the last frame of its key that the
  // channel holds. A frame that the test expects to be dropped leaves the model at once.
  function automatic void frame_arrived(input int serial);
    frames[serial].arrived = 1;
    frames[serial].tail_cycle = cycle;
    if (frames[serial].local_forward) begin
      frames[serial].own_launch = now;
      frames[serial].launch = now;
    end
    frames[serial].late = !frames[serial].local_forward && time_reached(now, frames[serial].own_launch);
    bound_intake(serial);
    if (frames[serial].drop_expected) begin
      frames[serial].dropped = 1;
      frames[serial].finished_cycle = cycle;
      return;
    end
    for (int i = serial - 1; i >= 0; i--) begin
      if (is_held(i) && frames[i].channel == frames[serial].channel &&
          key_of(frames[i].header) == key_of(frames[serial].header)) begin
        if (!time_reached(frames[serial].launch, frames[i].launch)) frames[serial].launch = frames[i].launch;
        break;
      end
    end
    held_count[frames[serial].channel]++;
  endfunction

  // A frame dropped by the unit leaves the model
  function automatic void mark_dropped(input int serial);
    if (!frames[serial].dropped && frames[serial].arrived) held_count[frames[serial].channel]--;
    frames[serial].dropped = 1;
    frames[serial].finished_cycle = cycle;
  endfunction

  // Bound the clock in which the intake takes a frame, and the clock in which its channel takes it over
  // The intake takes frames in tail order and waits while the frame's channel finishes what it does,
  // which is one operation under way at most. Where the model knows every operation of the channel, the
  // wait ends with the last of them. Tails of both virtual channels in one clock may be taken in either
  // order, so both frames get the later bound.
  function automatic void bound_intake(input int serial);
    int channel;
    longint take;
    longint wait_clocks;
    longint hand;
    bit joins;
    channel = frames[serial].channel;
    take = cycle + IDLE_INTAKE_CLOCKS;
    if (intake_free_cycle > take) take = intake_free_cycle;
    frames[serial].intake_deadline = take;
    if (last_tail_serial >= 0 && frames[last_tail_serial].tail_cycle == cycle) frames[last_tail_serial].intake_deadline = take;
    last_tail_serial = serial;
    if (!frames[serial].late && !frames[serial].local_forward) intake_waiting.push_back(serial);

    // Wait for the channel, then let it enter the queue or join the backlog
    wait_clocks = channel_busy_cycle[channel] - take;
    if (wait_clocks < 0) wait_clocks = 0;
    if (wait_clocks > OPERATION_CLOCKS || take <= channel_loose_cycle[channel]) wait_clocks = OPERATION_CLOCKS;
    hand = take + wait_clocks;
    intake_free_cycle = hand + 1;
    joins = frames[serial].drop_expected || held_count[channel] >= QUEUE_DEPTH ||
            cycle - channel_full_cycle[channel] <= FREE_CLOCKS + OPERATION_CLOCKS;
    channel_busy_cycle[channel] = hand + (joins ? JOIN_CLOCKS : ENTER_CLOCKS);

    // Leave the channel's timing open while the exchanges that the join can start run
    if (joins) expect_exchanges(serial, take);
  endfunction

  // Bound the exchanges that a frame joining the backlog can start
  // Once a channel has settled, every queued entry launches no later than the backlog's first frames,
  // so the queue holds the 32 earliest frames and a join can start an exchange only by launching before
  // the 32nd of the others. While the channel may still be exchanging, any later frame can be given back.
  // Each exchange makes at most the previous entry of the given-back key qualify, so a chain holds one
  // exchange more than the frames of any one key.
  function automatic void expect_exchanges(input int serial, input longint take);
    int channel;
    int others;
    int later;
    int largest_key;
    int per_key[logic [KEY_W-1:0]];
    longint last;
    channel = frames[serial].channel;
    others = 0;
    later = 0;
    largest_key = 1;
    foreach (frames[i]) begin
      if (frames[i].channel == channel && (i == serial || is_held(i))) begin
        logic [KEY_W-1:0] key;
        key = key_of(frames[i].header);
        per_key[key] = per_key.exists(key) ? per_key[key] + 1 : 1;
        if (per_key[key] > largest_key) largest_key = per_key[key];
        if (i != serial) begin
          others++;
          if (!time_reached(frames[serial].own_launch, frames[i].launch)) later++;
        end
      end
    end
    if (later == 0 || (take > channel_loose_cycle[channel] && later < others - (QUEUE_DEPTH - 1))) return;
    last = channel_busy_cycle[channel] + longint'(largest_key + 1) * EXCHANGE_CLOCKS;
    if (last > channel_loose_cycle[channel]) channel_loose_cycle[channel] = last;
  endfunction

  // Account for the removal, the refill and the read-ahead of the next first frame after a done status
  // An aborted frame was due when offered and stays due, so it is never given back and starts no exchange.
  function automatic void status_sent(input int channel, input bit done);
    longint start;
    if (!done) return;
    start = cycle + FREE_CLOCKS;
    if (channel_busy_cycle[channel] > start) start = channel_busy_cycle[channel];
    channel_busy_cycle[channel] = start + REFILL_ROW_CLOCKS;
  endfunction

  // Mark a frame whose launch the count reaches before the intake has surely taken it
  // The intake clock shows at no port, so such a frame may be counted late or not.
  always @(posedge clk) begin
    for (int k = intake_waiting.size() - 1; k >= 0; k--) begin
      int serial;
      serial = intake_waiting[k];
      if (cycle > frames[serial].intake_deadline) begin
        intake_waiting.delete(k);
      end else if (time_reached(now, frames[serial].own_launch)) begin
        frames[serial].late_possible = 1;
        intake_waiting.delete(k);
      end
    end
  end

  // Close the intake window of an offered frame and of every frame whose tail came before it
  // The intake takes frames in tail order, and a frame is offered only after it was taken.
  function automatic void intake_proven(input int serial);
    for (int k = intake_waiting.size() - 1; k >= 0; k--) begin
      if (intake_waiting[k] == serial || frames[intake_waiting[k]].tail_cycle < frames[serial].tail_cycle) intake_waiting.delete(k);
    end
  endfunction

  // Remember when a channel last held more frames than its queue
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CAN; c++) begin
      if (held_count[c] > QUEUE_DEPTH) begin
        crowded_cycle[c] = cycle;
        any_crowded_cycle = cycle;
      end
      if (held_count[c] >= QUEUE_DEPTH) channel_full_cycle[c] = cycle;
    end
  end

  // Keep each held frame's launch as reached once the count has passed it, whatever the wait
  always @(posedge clk) begin
    foreach (frames[i]) begin
      if (!frames[i].reached && is_held(i) && time_reached(now_history[1], frames[i].launch)) begin
        frames[i].reached = 1;
        frames[i].due_cycle = cycle;
      end
    end
  end

  // Fabric drivers, one per virtual channel
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_fabric
    int position;
    int current;
    initial begin
      position = 0;
      current = -1;
      fabric_in.valid[vc] = 1'b0;
      fabric_in.flit[vc] = '0;
    end
    always @(posedge clk) begin
      if (!rst_n) begin
        fabric_in.valid[vc] <= 1'b0;
        position = 0;
        current = -1;
      end else begin
        if (fabric_in.valid[vc] && fabric_in.ready[vc]) begin
          if (fabric_in.flit[vc].tail) begin
            frame_arrived(current);
            current = -1;
            position = 0;
          end else begin
            position++;
          end
        end
        if (current < 0 && send_queue[vc].size() > 0 && (fabric_in.valid[vc] == 1'b0 || fabric_in.ready[vc])) begin
          current = send_queue[vc].pop_front();
          position = 0;
        end
        if (current >= 0 && ($urandom_range(0, 99) >= fabric_stall_percent || (fabric_in.valid[vc] && !fabric_in.ready[vc]))) begin
          flit_t flit;
          desc_can_egress_t desc;
          desc = '0;
          desc.local_forward = frames[current].local_forward;
          desc.channel = can_ch_t'(frames[current].channel);
          desc.length = RECORD_LEN_W'(12 + 4 * frames[current].beats);
          desc.header = frames[current].header;
          desc.launch_time = frames[current].local_forward ? time_t'($urandom) : frames[current].own_launch;
          flit.endpoint = SRC_UNPACKER;
          flit.head = position == 0;
          flit.tail = position == frames[current].cell_count - 1;
          flit.handle = frames[current].cells[position];
          flit.desc = (position == 0) ? desc_t'(desc) : '0;
          if (!(fabric_in.valid[vc] && !fabric_in.ready[vc])) begin
            fabric_in.flit[vc] <= flit;
          end
          fabric_in.valid[vc] <= 1'b1;
        end else begin
          fabric_in.valid[vc] <= 1'b0;
        end
      end
    end
  end

  // Buffer manager model
  logic [2:0] read_pipe_valid;
  cell_t read_pipe_handle[3];
  always @(posedge clk) begin
    buffer.read_ready <= $urandom_range(0, 99) >= read_stall_percent;
    buffer.free_ready <= $urandom_range(0, 99) >= free_stall_percent;
    read_pipe_valid <= {read_pipe_valid[1:0], rst_n && buffer.read_valid && buffer.read_ready};
    read_pipe_handle[0] <= buffer.read_handle;
    read_pipe_handle[1] <= read_pipe_handle[0];
    read_pipe_handle[2] <= read_pipe_handle[1];
    if (rst_n && buffer.read_valid && buffer.read_ready && !cell_owned[buffer.read_handle]) begin
      fail($sformatf("read of cell %0d that the unit does not own", buffer.read_handle));
    end
    if (rst_n && buffer.free_valid && buffer.free_ready) begin
      if (!cell_owned[buffer.free_handle]) begin
        fail($sformatf("free of cell %0d that the unit does not own", buffer.free_handle));
      end
      cell_owned[buffer.free_handle] = 1'b0;
      free_cells.push_back(buffer.free_handle);
    end
  end
  assign buffer.read_resp_valid = read_pipe_valid[2];
  assign buffer.read_resp_data = cell_data[read_pipe_handle[2]];
  assign buffer.alloc_ready = 1'b0;
  assign buffer.alloc_resp_valid = 1'b0;
  assign buffer.alloc_resp_ok = 1'b0;
  assign buffer.alloc_resp_handle = '0;
  assign buffer.write_ready = 1'b0;

  // Link RAM model
  int link_stall_percent;
  logic link_write_open;
  logic link_read_open;
  assign buffer.link_write_ready = link_write_open;
  assign buffer.link_read_ready = link_read_open && !(buffer.link_write_valid && link_write_open);
  logic [2:0] link_pipe_valid;
  cell_t link_pipe_next[3];
  always @(posedge clk) begin
    link_write_open <= $urandom_range(0, 99) >= link_stall_percent;
    link_read_open <= $urandom_range(0, 99) >= link_stall_percent;
    link_pipe_valid <= {link_pipe_valid[1:0], rst_n && buffer.link_read_valid && buffer.link_read_ready};
    link_pipe_next[0] <= link_ram[buffer.link_read_handle];
    link_pipe_next[1] <= link_pipe_next[0];
    link_pipe_next[2] <= link_pipe_next[1];
    if (rst_n && buffer.link_read_valid && buffer.link_read_ready && !cell_owned[buffer.link_read_handle]) begin
      fail($sformatf("link read of cell %0d that the unit does not own", buffer.link_read_handle));
    end
    if (rst_n && buffer.link_write_valid && buffer.link_write_ready) begin
      if (!cell_owned[buffer.link_write_handle] || !cell_owned[buffer.link_write_next]) begin
        fail($sformatf("link write %0d to %0d on a cell the unit does not own", buffer.link_write_handle, buffer.link_write_next));
      end
      link_ram[buffer.link_write_handle] = buffer.link_write_next;
    end
  end
  assign buffer.link_resp_valid = link_pipe_valid[2];
  assign buffer.link_resp_next = link_pipe_next[2];

  // Statistics collector
  always @(posedge clk) begin
    stat.ready <= $urandom_range(0, 99) >= stat_stall_percent;
    if (rst_n && stat.valid && stat.ready) begin
      if (stat.event_data.set != STAT_SET_CHANNEL) begin
        fail("statistics event outside the channel set");
      end
      stat_count[stat.event_data.index[2:0]][stat.event_data.counter]++;
    end
  end

  // Controller models
  longint status_cycle[NUM_CAN];
  int latency_worst;
  int latency_checked;
  bit check_latency;
  bit stale_inject;
  bit stale_now[NUM_CAN];

  for (genvar c = 0; c < NUM_CAN; c++) begin : g_controller
    int serial;
    int beat;
    int wait_clocks;
    int phase;
    logic [TX_TAG_W-1:0] tag;
    can_header_t header;
    bit was_offering;

    initial begin
      phase = 0;
      was_offering = 0;
      can_tx_ready[c] = 1'b0;
      can_tx_status_valid[c] = 1'b0;
      can_tx_status_tag[c] = '0;
      can_tx_status_done[c] = 1'b0;
    end

    always @(posedge clk) begin
      can_tx_status_valid[c] <= 1'b0;
      if (!rst_n) begin
        phase = 0;
        was_offering = 0;
      end else if (operational) begin
        // Check every new offer against the queue rules
        if (can_tx_valid[c] && can_tx_first[c] && !was_offering) begin
          check_offer(c);
        end
        was_offering = can_tx_valid[c] && can_tx_first[c] && !can_tx_ready[c];
        if (phase == 0 && !can_tx_valid[c] && can_tx_last[c]) begin
          fail($sformatf("channel %0d: last high with no frame offered or held", c));
        end

        if (can_tx_valid[c] && can_tx_ready[c]) begin
          if (can_tx_first[c]) begin
            header = '{id: can_tx_id[c], ide: can_tx_ide[c], fdf: can_tx_fdf[c], brs: can_tx_brs[c], esi: can_tx_esi[c], dlc: can_tx_dlc[c]};
            tag = can_tx_tag[c];
            beat = 0;
            serial = -1;
            if (phase != 0) fail($sformatf("channel %0d: header beat while a frame sits in the controller", c));
            phase = 1;
            if (can_tx_last[c]) begin
              serial = match_frame(c, header, '0, 0);
              phase = 2;
              wait_clocks = $urandom_range(status_delay_min, status_delay_max);
            end
          end else begin
            if (phase != 1) fail($sformatf("channel %0d: payload beat without a header", c));
            if (beat == 0) serial = match_frame(c, header, can_tx_data[c], 1);
            if (serial >= 0 && frames[serial].words[beat] !== can_tx_data[c]) begin
              fail($sformatf("channel %0d frame %0d: payload word %0d is %h, expected %h", c, serial, beat, can_tx_data[c], frames[serial].words[beat]));
            end
            if (serial >= 0 && can_tx_last[c] != (beat == frames[serial].beats - 1)) begin
              fail($sformatf("channel %0d frame %0d: last mark on beat %0d", c, serial, beat));
            end
            beat++;
            if (can_tx_last[c]) begin
              phase = 2;
              wait_clocks = $urandom_range(status_delay_min, status_delay_max);
            end
          end
        end else if (phase == 2 && !controller_hold) begin
          if (wait_clocks > 0) begin
            wait_clocks--;
          end else begin
            bit abort;
            abort = $urandom_range(0, 99) < abort_percent;
            can_tx_status_valid[c] <= 1'b1;
            can_tx_status_tag[c] <= tag;
            can_tx_status_done[c] <= !abort;
            status_cycle[c] = cycle;
            status_sent(c, !abort);
            if (serial >= 0) begin
              frames[serial].in_controller = 0;
              frames[serial].left_controller_cycle = cycle;
              handovers[c].push_back(serial);
              handover_done[c].push_back(!abort);
              if (abort) begin
                expected_aborts[c]++;
              end else begin
                check_order(serial);
                if (frames[serial].delivered) fail($sformatf("channel %0d frame %0d: sent twice", c, serial));
                frames[serial].delivered = 1;
                frames[serial].finished_cycle = cycle;
                held_count[c]--;
                delivered_total++;
              end
            end
            phase = 0;
          end
        end else if (phase == 0 && (stale_now[c] || (stale_inject && $urandom_range(0, 199) == 0 && !(can_tx_valid[c] && can_tx_first[c])))) begin
          stale_now[c] = 0;
          can_tx_status_valid[c] <= 1'b1;
          can_tx_status_tag[c] <= 4'($urandom);
          can_tx_status_done[c] <= 1'($urandom);
          expected_stale[c]++;
        end
        can_tx_ready[c] <= (phase == 0 || phase == 1) && ($urandom_range(0, 99) >= tx_stall_percent);
      end else begin
        can_tx_ready[c] <= 1'b0;
      end
    end
  end

  // Identify the frame on the controller by its serial word, or by ID for frames without data
  function automatic int match_frame(input int channel, input can_header_t header, input logic [31:0] first_word, input bit has_data);
    int found;
    found = -1;
    if (has_data && first_word < 32'(frames.size()) && frames[first_word].channel == channel && frames[first_word].beats > 0) begin
      found = int'(first_word);
    end else if (!has_data) begin
      foreach (frames[i]) begin
        if (found < 0 && frames[i].channel == channel && is_held(i) && frames[i].beats == 0 && frames[i].header == header) begin
          found = i;
        end
      end
    end
    if (found < 0) begin
      fail($sformatf("channel %0d: frame with ID %h not in the model", channel, header.id));
      return -1;
    end
    if (frames[found].header != header) begin
      fail($sformatf("channel %0d frame %0d: header %p, expected %p", channel, found, header, frames[found].header));
    end
    if (!is_held(found)) begin
      fail($sformatf("channel %0d frame %0d: handed over when not held", channel, found));
    end
    check_key_first(found, "handed over");
    frames[found].in_controller = 1;
    checked++;
    return found;
  endfunction

  // No earlier frame of the key may still be held when a frame is offered or handed over
  function automatic void check_key_first(input int serial, input string what);
    for (int i = 0; i < serial; i++) begin
      if (frames[i].channel == frames[serial].channel && is_held(i) && key_of(frames[i].header) == key_of(frames[serial].header)) begin
        fail($sformatf("channel %0d: frame %0d %s before earlier frame %0d of its key", frames[serial].channel, serial, what, i));
        break;
      end
    end
  endfunction

  // A frame finishes only after every earlier frame with its ID on its channel
  function automatic void check_order(input int serial);
    for (int i = 0; i < serial; i++) begin
      if (frames[i].channel == frames[serial].channel && is_held(i) && key_of(frames[i].header) == key_of(frames[serial].header)) begin
        fail($sformatf("channel %0d: frame %0d done before earlier same-ID frame %0d", frames[serial].channel, serial, i));
        break;
      end
    end
  endfunction

  // Decide whether a due frame is surely in its queue
  // On a channel that has held no more than 32 frames for a while, every frame is queued once the
  // intake has taken it. Otherwise, a frame still in the backlog once the exchanges are done leaves
  // 32 queued entries, each due, within the exchange margin of the count, no later than the frame
  // itself, or in the controller. Fewer such frames in the window mean that the frame is queued.
  function automatic bit surely_queued(input int serial);
    int channel;
    int ahead;
    time_t bound;
    channel = frames[serial].channel;
    if (cycle - crowded_cycle[channel] > CROWD_CLOCKS) begin
      if (cycle - any_crowded_cycle > CROWD_CLOCKS) return cycle - frames[serial].tail_cycle > INTAKE_CLOCKS + 4;
      return cycle - frames[serial].tail_cycle > CROWD_CLOCKS;
    end
    if (cycle - frames[serial].tail_cycle <= CROWD_CLOCKS) return 0;
    bound = now + EXCHANGE_MARGIN_NS + TIME_PER_CLOCK;
    if (!time_reached(bound, frames[serial].launch)) bound = frames[serial].launch;
    ahead = 0;
    foreach (frames[i]) begin
      if (i != serial && frames[i].channel == channel && frames[i].arrived && !frames[i].dropped &&
          (!frames[i].delivered || cycle - frames[i].finished_cycle <= CROWD_CLOCKS) && time_reached(bound, frames[i].launch)) begin
        ahead++;
      end
    end
    return ahead < QUEUE_DEPTH;
  endfunction

  function automatic bit first_of_key(input int serial);
    for (int i = 0; i < serial; i++) begin
      if (frames[i].channel == frames[serial].channel && is_held(i) && key_of(frames[i].header) == key_of(frames[serial].header)) return 0;
    end
    return 1;
  endfunction

  // The offer is due, comes after the earlier frames of its key, and no lower key was eligible and queued
  function automatic void check_offer(input int channel);
    can_header_t header;
    int candidate;
    header = '{id: can_tx_id[channel], ide: can_tx_ide[channel], fdf: can_tx_fdf[channel], brs: can_tx_brs[channel],
               esi: can_tx_esi[channel], dlc: can_tx_dlc[channel]};
    candidate = -1;
    foreach (frames[i]) begin
      if (candidate < 0 && frames[i].channel == channel && is_held(i) && !frames[i].in_controller && frames[i].header == header) begin
        candidate = i;
      end
    end
    if (candidate < 0) begin
      fail($sformatf("channel %0d: offer of ID %h matches no held frame", channel, header.id));
      return;
    end
    if (frames[candidate].offer_cycle < 0) frames[candidate].offer_cycle = cycle;
    intake_proven(candidate);
    check_key_first(candidate, "offered");
    if (!frames[candidate].reached && !time_reached(now_history[1], frames[candidate].launch)) begin
      fail($sformatf("channel %0d frame %0d: offered at %0d before its launch %0d", channel, candidate, now, frames[candidate].launch));
    end
    foreach (frames[i]) begin
      if (frames[i].channel == channel && is_held(i) && !frames[i].in_controller && cycle - frames[i].left_controller_cycle > 2 &&
          frames[i].reached && cycle - frames[i].due_cycle > 1 && key_of(frames[i].header) < key_of(header) &&
          first_of_key(i) && surely_queued(i)) begin
        fail($sformatf("channel %0d: offered ID %h while lower ID %h (frame %0d) was due and queued", channel, header.id, frames[i].header.id, i));
        break;
      end
    end
    if ((check_latency || frames[candidate].prompt) && !frames[candidate].late) begin
      int latency;
      latency = time_reached(now_history[3], frames[candidate].launch) ? 3 :
                time_reached(now_history[2], frames[candidate].launch) ? 2 :
                time_reached(now_history[1], frames[candidate].launch) ? 1 : 0;
      if (latency > 1 && !(frames[candidate].prompt && cycle - status_cycle[channel] <= FREE_CLOCKS)) begin
        if (frames[candidate].prompt && !check_latency) begin
          fail($sformatf("channel %0d frame %0d: offered %0d clocks after its launch and %0d after the controller's last status",
                         channel, candidate, latency, cycle - status_cycle[channel]));
        end else begin
          fail($sformatf("channel %0d frame %0d: offered %0d clocks after its launch", channel, candidate, latency));
        end
      end
      if (latency > latency_worst) latency_worst = latency;
      latency_checked++;
      frames[candidate].measured = 1;
    end
  endfunction

  // Register access
  task automatic csr_access(input bit write, input int offset, input logic [31:0] wdata, output logic [31:0] rdata, output bit error);
    csr.req_valid <= 1'b1;
    csr.req_write <= write;
    csr.req_addr <= CSR_ADDR_W'(offset);
    csr.req_wdata <= wdata;
    @(posedge clk);
    while (!csr.req_ready) @(posedge clk);
    csr.req_valid <= 1'b0;
    @(posedge clk);
    while (!csr.resp_valid) @(posedge clk);
    rdata = csr.resp_rdata;
    error = csr.resp_error;
  endtask

  task automatic csr_write(input int offset, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    csr_access(1, offset, wdata, rdata, error);
    if (error) fail($sformatf("write of register %h refused", offset));
  endtask

  task automatic csr_read(input int offset, output logic [31:0] rdata);
    bit error;
    csr_access(0, offset, '0, rdata, error);
    if (error) fail($sformatf("read of register %h refused", offset));
  endtask

  // Status poller, one read of a channel's status after another
  bit poll_status;
  int poll_channel;
  longint poll_cycle[$];
  logic [31:0] poll_value[$];

  initial poll_status = 0;

  always @(posedge clk) begin
    if (poll_status) begin
      if (csr.resp_valid) begin
        poll_cycle.push_back(cycle);
        poll_value.push_back(csr.resp_rdata);
      end
      csr.req_valid <= 1'b1;
      csr.req_write <= 1'b0;
      csr.req_addr <= CSR_ADDR_W'(REG_CHANNEL_STATUS_BASE + poll_channel);
      csr.req_wdata <= '0;
    end
  end

  task automatic start_polling(input int channel);
    poll_channel = channel;
    poll_cycle.delete();
    poll_value.delete();
    poll_status = 1;
  endtask

  // Stop polling and let the last response go by
  task automatic stop_polling();
    poll_status = 0;
    @(posedge clk);
    csr.req_valid <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // Check the polled backlog count against a limit and for steps larger than the clocks between samples
  // Each channel serves one operation at a time and each changes the count by at most one.
  task automatic check_polled_count(input int limit, output int peak);
    int previous;
    peak = 0;
    previous = -1;
    foreach (poll_value[k]) begin
      int backlog;
      backlog = int'(poll_value[k][23:16]);
      if (backlog > peak) peak = backlog;
      if (backlog > limit) fail($sformatf("[%0d] backlog count %0d over the limit of %0d", poll_cycle[k], backlog, limit));
      if (k > 0 && (backlog - previous > poll_cycle[k] - poll_cycle[k-1] || previous - backlog > poll_cycle[k] - poll_cycle[k-1])) begin
        fail($sformatf("[%0d] backlog count went from %0d to %0d in %0d clocks", poll_cycle[k], previous, backlog,
                       poll_cycle[k] - poll_cycle[k-1]));
      end
      previous = backlog;
    end
  endtask

  task automatic read_channel_status(input int channel, output int queued, output int backlog, output int keys);
    logic [31:0] status;
    csr_read(REG_CHANNEL_STATUS_BASE + channel, status);
    queued = int'(status[5:0]);
    backlog = int'(status[23:16]);
    keys = int'(status[31:24]);
  endtask

  // Compare queued entries, backlog frames and backlog keys with the model's figures
  task automatic check_channel_status(input int channel, input int queued, input int backlog, input int keys, input string when);
    int read_queued;
    int read_backlog;
    int read_keys;
    read_channel_status(channel, read_queued, read_backlog, read_keys);
    $display("[%0d] channel %0d %s: %0d queued, %0d backlog frames of %0d keys", cycle, channel, when, read_queued, read_backlog, read_keys);
    if (read_queued != queued || read_backlog != backlog || read_keys != keys) begin
      fail($sformatf("channel %0d %s: %0d queued, %0d backlog frames of %0d keys, expected %0d, %0d and %0d", channel, when,
                     read_queued, read_backlog, read_keys, queued, backlog, keys));
    end
  endtask

  // Clocks within which a channel finishes an operation under way, the joins of the frames in its intake and
  // the exchanges they start
  function automatic int settle_clocks(input int joins, input int exchanges);
    return IDLE_INTAKE_CLOCKS + OPERATION_CLOCKS + joins * JOIN_CLOCKS + exchanges * EXCHANGE_CLOCKS;
  endfunction

  task automatic wait_arrived(input int serial);
    while (!frames[serial].arrived) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!operational) @(posedge clk);
  endtask

  task automatic idle_all();
    fabric_stall_percent = 0;
    link_stall_percent = 0;
    read_stall_percent = 0;
    free_stall_percent = 0;
    stat_stall_percent = 0;
    tx_stall_percent = 0;
    abort_percent = 0;
    status_delay_min = 0;
    status_delay_max = 0;
    controller_hold = 0;
  endtask

  task automatic wait_delivered(input int count, input int limit);
    int waited;
    waited = 0;
    while (delivered_total < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (delivered_total < count) fail($sformatf("only %0d of %0d frames delivered", delivered_total, count));
    $display("[%0d] %0d frames delivered", cycle, delivered_total);
  endtask

  // Wait for statistics and frees to drain, then compare counters
  task automatic final_checks(input bit all_delivered);
    int held;
    int late[NUM_CAN];
    int open_late[NUM_CAN];
    int late_total;
    int open_total;
    int counted_late;
    int drops[NUM_CAN];
    int out[NUM_CAN];
    logic [31:0] late_register;
    repeat (300) @(posedge clk);
    foreach (late[c]) begin
      late[c] = 0;
      open_late[c] = 0;
      drops[c] = 0;
      out[c] = 0;
    end
    foreach (frames[i]) begin
      if (frames[i].dropped) drops[frames[i].channel]++;
      if (frames[i].late) late[frames[i].channel]++;
      if (frames[i].late_possible) open_late[frames[i].channel]++;
      if (frames[i].delivered) out[frames[i].channel]++;
      if (all_delivered && !frames[i].delivered && !frames[i].dropped) fail($sformatf("frame %0d never delivered", i));
      if (frames[i].prompt && frames[i].delivered && !frames[i].late && !frames[i].measured) fail($sformatf("frame %0d delivered without a latency check", i));
    end
    $display("[%0d] %0d offers checked against their launch, worst %0d clocks", cycle, latency_checked, latency_worst);
    late_total = 0;
    open_total = 0;
    counted_late = 0;
    foreach (late[c]) begin
      late_total += late[c];
      open_total += open_late[c];
      counted_late += stat_count[c][STAT_LATE];
    end
    $display("[%0d] %0d frames late on arrival, %0d more launching before the intake surely took them", cycle, late_total, open_total);
    held = 0;
    foreach (cell_owned[h]) if (cell_owned[h]) held++;
    if (all_delivered && held != 0) fail($sformatf("%0d cells never freed", held));
    for (int c = 0; c < NUM_CAN; c++) begin
      if (stat_count[c][STAT_FRAMES_OUT] != out[c]) fail($sformatf("channel %0d: %0d frames out counted, expected %0d", c, stat_count[c][STAT_FRAMES_OUT], out[c]));
      if (stat_count[c][STAT_LATE] < late[c] || stat_count[c][STAT_LATE] > late[c] + open_late[c]) begin
        fail($sformatf("channel %0d: %0d late counted, expected %0d to %0d", c, stat_count[c][STAT_LATE], late[c], late[c] + open_late[c]));
      end
      if (stat_count[c][32'(DROP_TX_QUEUE_FULL)] != drops[c]) fail($sformatf("channel %0d: %0d queue-full drops counted, expected %0d", c, stat_count[c][32'(DROP_TX_QUEUE_FULL)], drops[c]));
      if (stat_count[c][STAT_ABORTS] != expected_aborts[c]) fail($sformatf("channel %0d: %0d aborts counted, expected %0d", c, stat_count[c][STAT_ABORTS], expected_aborts[c]));
      if (stat_count[c][STAT_STALE_STATUS] != expected_stale[c]) fail($sformatf("channel %0d: %0d stale statuses counted, expected %0d", c, stat_count[c][STAT_STALE_STATUS], expected_stale[c]));
    end
    csr_read(REG_LATE_COUNT, late_register);

    // Expect the late frames counted on the channels, each of them within its bounds
    if (late_register != 32'(counted_late) || counted_late < late_total || counted_late > late_total + open_total) begin
      fail($sformatf("LATE_COUNT reads %0d, %0d late frames counted on the channels, expected %0d to %0d", late_register,
                     counted_late, late_total, late_total + open_total));
    end
  endtask

  function automatic void clear_model();
    frames.delete();
    send_queue[0].delete();
    send_queue[1].delete();
    free_cells.delete();
    for (int h = 0; h < NUM_CELLS; h++) begin
      cell_owned[h] = 1'b0;
      free_cells.push_back(cell_t'((h * 37) % NUM_CELLS));
    end
    foreach (stat_count[i, j]) stat_count[i][j] = 0;
    foreach (expected_aborts[c]) begin
      expected_aborts[c] = 0;
      expected_stale[c] = 0;
    end
    delivered_total = 0;
    intake_waiting.delete();
    intake_free_cycle = -1000;
    last_tail_serial = -1;
    any_crowded_cycle = -CROWD_CLOCKS - 1;
    foreach (held_count[c]) begin
      held_count[c] = 0;
      channel_busy_cycle[c] = -1000;
      channel_loose_cycle[c] = -1000;
      channel_full_cycle[c] = -1000;
      status_cycle[c] = -1000;
      crowded_cycle[c] = -CROWD_CLOCKS - 1;
      handovers[c].delete();
      handover_done[c].delete();
    end
  endfunction

  `include "tb_can_egress_tests.svh"

  initial begin
    logic [31:0] rdata;
    if (!$value$plusargs("test=%s", test_name)) test_name = "idle_latency";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);
    errors = 0;
    checked = 0;
    cycle = 0;
    now = 32'd1000;
    linear = 32'd77000;
    link_pipe_valid = '0;
    step_pending = 1'b0;
    step_amount = '0;
    count_jump = '0;
    latency_worst = 0;
    latency_checked = 0;
    check_latency = 0;
    stale_inject = 0;
    csr.req_valid = 1'b0;
    csr.req_write = 1'b0;
    csr.req_addr = '0;
    csr.req_wdata = '0;
    read_pipe_valid = '0;
    idle_all();
    clear_model();
    rst_n = 1'b0;
    do_reset();
    run_test(test_name);
    if (errors != 0) begin
      $display("ERROR: %0d errors", errors);
      $fatal(1, "test failed");
    end
    $display("%0d handovers checked", checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
