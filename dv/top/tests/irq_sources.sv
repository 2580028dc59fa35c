// Interrupt sources at the ports

localparam bit [15:0] GLOBAL_CONTROL = 16'h00C;
localparam bit [15:0] GLOBAL_IRQ_STATUS = 16'h020;
localparam bit [15:0] GLOBAL_IRQ_ENABLE = 16'h024;
localparam int IRQ_BITS = 19;
localparam bit [IRQ_BITS-1:0] IRQ_ALL = '1;
localparam bit [15:0] GLOBAL_SCRATCH_ADDRESS = 16'h010;
localparam int HOST_TYPE_REPORT = 3;

// Status bits of the registers chapter (Interrupts)
typedef enum int {
  IRQ_TIME_STEP = 0,
  IRQ_CAN_POLICED = 1,
  IRQ_BUFFER_REFUSED = 2,
  IRQ_RECORD_EXPIRED = 3,
  IRQ_FRER_TIMEOUT = 4,
  IRQ_FRER_ROGUE = 5,
  IRQ_METER_RED = 6,
  IRQ_HOST_FRAME_DROP = 7,
  IRQ_OVERSIZE = 8,
  IRQ_CONTAINER_DISCARD = 9,
  IRQ_CAN_LATE = 10,
  IRQ_CAN_STALE_STATUS = 11,
  IRQ_CAN_QUEUE_FULL = 12,
  IRQ_TIMESTAMP_REPORT = 13,
  IRQ_TIMESTAMP_LOST = 14,
  IRQ_HOST_IN_DROP = 15,
  IRQ_COMMIT_DONE = 16,
  IRQ_COMMIT_ERROR = 17,
  IRQ_STAGE_OVERFLOW = 18
} irq_bit_e;

// Receive streams and CAN IDs of the stimuli
localparam int IRQ_STREAM_POLICED = 90;
localparam int IRQ_STREAM_METER = 91;
localparam int IRQ_STREAM_ROGUE = 92;
localparam int IRQ_STREAM_TIMEOUT = 93;
localparam int IRQ_STREAM_LATE = 94;
localparam int IRQ_STREAM_REFUSED = 95;
localparam int IRQ_STREAM_DISCARD = 96;
localparam int IRQ_STREAM_EXPIRED = 97;
localparam int IRQ_STREAM_FULL = 98;
localparam int IRQ_POLICER = 5;
localparam int IRQ_METER = 5;
localparam int IRQ_FULL_CHANNEL = 4;
localparam longint IRQ_FULL_AHEAD_NS = 100_000;

// Tagged frames sent with host_out stalled, and the report queue of the host port chapter (Timestamps)
localparam int IRQ_STAMPED_FRAMES = 10;
localparam int IRQ_REPORT_QUEUE = 8;

// Interrupt model with the bits known to be set, the bits whose event may come in any clock, and the enables.
// A bit with an exactly stated set clock is put in irq_due for that clock instead of irq_possible.
bit                irq_watch;
bit                irq_in_reset;
longint            irq_clock;
bit [IRQ_BITS-1:0] irq_known;
bit [IRQ_BITS-1:0] irq_possible;
bit [IRQ_BITS-1:0] irq_enable_model;
bit [IRQ_BITS-1:0] irq_due[longint];
bit                irq_level;
longint            irq_rise_clock;
int                irq_mismatches;
longint            irq_clocks_checked;
longint            irq_high_clocks;

// Exact events seen at the ports
bit [31:0]         irq_time_previous;
bit                irq_time_valid;
bit                irq_steps_expected;
longint            irq_step_clock;
longint            irq_report_clock;
int                irq_reports_started;
bit                irq_host_out_open;
bit                irq_overflow_armed;
longint            irq_overflow_clock;

// APB completions seen by the monitor, with the first clock of each access phase
longint            irq_pready_clock[$];
bit [15:0]         irq_pready_address[$];
bit                irq_pready_write[$];
longint            irq_access_clock[$];
bit                irq_in_access;
longint            irq_access_start;

// Release of the last reset and the first clock of host_in_tready after it, which is the first operational
// clock (host port chapter, Reset)
bit                irq_after_reset;
longint            irq_release_clock;
longint            irq_operational_clock;

// Clock trace of irq while a meeting trial runs
bit                irq_tracing;
bit                irq_trace[longint];

// Events made per bit, for the log
int                irq_fired[IRQ_BITS];

// Port of the meter, host drop and oversize stimuli
int                irq_port;

// Bit names in lower case, because the test runner takes any line with the upper-case word for an error
function automatic string irq_name(int b);
  irq_bit_e value = irq_bit_e'(b);
  return value.name().tolower();
endfunction

function automatic void irq_mismatch(string what);
  irq_mismatches++;
  if (irq_mismatches <= 20) error(what);
  else tb_errors++;
endfunction

function automatic void irq_add_due(longint clock, int b);
  bit [IRQ_BITS-1:0] bits = irq_due.exists(clock) ? irq_due[clock] : '0;
  bits[b] = 1'b1;
  irq_due[clock] = bits;
endfunction

// Interrupt monitor, which takes APB completions first, then exact events due in this clock, then the line
always @(posedge clk) begin
  bit must;
  bit may;
  bit [IRQ_BITS-1:0] candidates;
  bit [IRQ_BITS-1:0] value;
  irq_clock++;
  if (!irq_watch) begin
    irq_level = 1'b0;
  end else if (rst_n !== 1'b1) begin
    irq_known = '0;
    irq_enable_model = '0;
    irq_due.delete();
    irq_time_valid = 1'b0;
    irq_host_out_open = 1'b0;
    irq_overflow_armed = 1'b0;

    // The reset is synchronous, so irq may keep its value until the first edge that takes rst_n low
    if (irq_in_reset && irq !== 1'b0) irq_mismatch($sformatf("irq is %b in reset", irq));
    irq_in_reset = 1'b1;
    irq_after_reset = 1'b1;
    irq_level = 1'b0;
  end else begin
    if (irq_in_reset) irq_release_clock = irq_clock;
    irq_in_reset = 1'b0;
    if (irq_after_reset && host_in_tready === 1'b1) begin
      irq_after_reset = 1'b0;
      irq_operational_clock = irq_clock;
    end
    if (apb_psel === 1'b1 && apb_penable === 1'b1 && !irq_in_access) begin
      irq_in_access = 1'b1;
      irq_access_start = irq_clock;
    end
    if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1) begin
      irq_in_access = 1'b0;
      irq_access_clock.push_back(irq_access_start);
      irq_pready_clock.push_back(irq_clock);
      irq_pready_address.push_back(apb_paddr);
      irq_pready_write.push_back(apb_pwrite === 1'b1);
      if (apb_pwrite === 1'b1 && apb_pslverr !== 1'b1) begin
        if (apb_paddr == GLOBAL_IRQ_STATUS) irq_known &= ~apb_pwdata[IRQ_BITS-1:0];
        else if (apb_paddr == GLOBAL_IRQ_ENABLE) irq_enable_model = apb_pwdata[IRQ_BITS-1:0];
      end
      if (apb_pwrite === 1'b1 && apb_paddr == GLOBAL_TABLE_COMMAND && apb_pslverr === 1'b1 && irq_overflow_armed) begin
        irq_overflow_armed = 1'b0;
        irq_overflow_clock = irq_clock;
        irq_known[IRQ_STAGE_OVERFLOW] = 1'b1;
      end
      if (apb_pwrite !== 1'b1 && apb_paddr == GLOBAL_IRQ_STATUS) begin
        value = apb_prdata[IRQ_BITS-1:0];
        if (apb_prdata[31:IRQ_BITS] != 0) irq_mismatch($sformatf("IRQ_STATUS reads 0x%08h", apb_prdata));
        if ((irq_known & ~value) != 0) begin
          irq_mismatch($sformatf("IRQ_STATUS reads 0x%05h without bits 0x%05h that were set", value,
                                 irq_known & ~value));
        end
        if ((value & ~(irq_known | irq_possible)) != 0) begin
          irq_mismatch($sformatf("IRQ_STATUS reads 0x%05h with bits 0x%05h that no event set", value,
                                 value & ~(irq_known | irq_possible)));
        end
        irq_known |= value;
      end
    end

    // Detect a time step as the first clock whose time_ns is not the last one plus the 3 ns increment,
    // while the test arms steps
    if (irq_steps_expected && irq_time_valid && time_ns != irq_time_previous + 32'd3) begin
      irq_step_clock = irq_clock;
      irq_add_due(irq_clock + 1, IRQ_TIME_STEP);
    end
    irq_time_previous = time_ns;
    irq_time_valid = 1'b1;

    // Detect a timestamp report by the header beat of a type 3 message taken on host_out
    if (host_out_tvalid === 1'b1 && host_out_tready === 1'b1) begin
      if (!irq_host_out_open && host_out_tdata[3:0] == 4'(HOST_TYPE_REPORT)) begin
        irq_report_clock = irq_clock;
        irq_reports_started++;
        irq_add_due(irq_clock + 1, IRQ_TIMESTAMP_REPORT);
      end
      irq_host_out_open = (host_out_tlast !== 1'b1);
    end
    if (irq_due.exists(irq_clock)) begin
      irq_known |= irq_due[irq_clock];
      irq_due.delete(irq_clock);
    end

    // Line against the model
    must = (irq_known & irq_enable_model) != 0;
    may = ((irq_known | irq_possible) & irq_enable_model) != 0;
    irq_clocks_checked++;
    if (irq === 1'b1) irq_high_clocks++;
    if (irq !== 1'b1 && irq !== 1'b0) begin
      irq_mismatch($sformatf("irq is %b in clock %0d", irq, irq_clock));
    end else if (irq === 1'b1 && !may) begin
      irq_mismatch($sformatf("irq high in clock %0d with status 0x%05h, possible 0x%05h, enable 0x%05h", irq_clock,
                             irq_known, irq_possible, irq_enable_model));
    end else if (irq === 1'b0 && must) begin
      irq_mismatch($sformatf("irq low in clock %0d with status 0x%05h and enable 0x%05h", irq_clock, irq_known,
                             irq_enable_model));
    end
    if (irq === 1'b1 && !must) begin
      candidates = irq_possible & irq_enable_model & ~irq_known;
      if ($countones(candidates) == 1) irq_known |= candidates;
    end
    if (irq === 1'b1 && !irq_level) irq_rise_clock = irq_clock;
    irq_level = (irq === 1'b1);
  end
  if (irq_tracing) irq_trace[irq_clock] = (irq === 1'b1);
end

// Wait for a clock of the monitor, at the falling edge so that a queued access starts at the next edge
task automatic irq_wait_clock(longint clock);
  do @(negedge clk); while (irq_clock < clock);
endtask

// Queue an access with a given idle gap before it and return its id
function automatic int irq_queue(bit write, bit [15:0] address, bit [31:0] data, int idle = 0);
  apb_request_t request;
  request.id = host.next_id++;
  request.write = write;
  request.address = address;
  request.wdata = data;
  request.strobe = 4'hF;
  request.prot = 3'b000;
  request.idle_before = idle;
  host.vif.apb_requests.push_back(request);
  return request.id;
endfunction

// PREADY clock of the last completed access to an address
function automatic longint irq_last_pready(bit [15:0] address);
  for (int i = irq_pready_clock.size() - 1; i >= 0; i--) begin
    if (irq_pready_address[i] == address) return irq_pready_clock[i];
  end
  return -1;
endfunction

task automatic irq_read(output bit [IRQ_BITS-1:0] value);
  bit [31:0] word;
  host.read_ok(GLOBAL_IRQ_STATUS, word);
  value = word[IRQ_BITS-1:0];
endtask

task automatic irq_enable(bit [IRQ_BITS-1:0] bits);
  host.write_ok(GLOBAL_IRQ_ENABLE, 32'(bits));
endtask

task automatic irq_clear(bit [IRQ_BITS-1:0] bits);
  host.write_ok(GLOBAL_IRQ_STATUS, 32'(bits));
endtask

// Declare that an event will have happened once a counter read shows it, and check the bit from then on
task automatic irq_counted(int b, string counter, longint count_before, longint count_after);
  if (count_after <= count_before) begin
    error($sformatf("irq_sources: %s: %s stayed at %0d, the stimulus made no event", irq_name(b), counter, count_before));
    return;
  end
  irq_fired[b] += int'(count_after - count_before);
  irq_known[b] = 1'b1;
  $display("irq_sources: %s: %s went from %0d to %0d", irq_name(b), counter, count_before, count_after);
endtask

// Read one counter as the block counts it
task automatic irq_counter(int set, int index, int id, output longint value);
  bit [31:0] word;
  read_counter(set, index, id, word);
  value = longint'(word);
endtask

task automatic irq_register(bit [15:0] window, int offset, output longint value);
  bit [31:0] word;
  reg_read(window, offset, word);
  value = longint'(word);
endtask

// Containers for the receive streams, sent on port A's express interface
task automatic irq_container(int stream, bit [15:0] number, longint age_ns, int records, int channel = 0,
                             int version = 1, int port = 0);
  ref_frame frames[$];
  ref_container container;
  for (int i = 0; i < records; i++) frames.push_back(rx_record(channel, 29'h040 + 29'(i), 1'b0, 1'b0, 4'd2));
  container = rx_container(stream, number, rx_linear - age_ns, frames);
  if (version != 1) container.bytes[24] = 8'(version);
  rx_send(port, container.bytes);
endtask

// PTP event frame for the host on port A
function automatic void irq_ptp_bytes(int serial, ref byte unsigned data[$]);
  data.delete();
  for (int i = 0; i < 6; i++) data.push_back(8'h01);
  for (int i = 0; i < 6; i++) data.push_back(8'h02);
  data.push_back(8'h88);
  data.push_back(8'hF7);
  data.push_back(8'h00);
  data.push_back(8'h02);
  while (data.size() < 60) data.push_back(8'(serial + data.size()));
endfunction

task automatic irq_host_out_stall(bit stall);
  host.vif.out_stall_percent = stall ? 100 : 0;
endtask

// Make one event of a source at the ports. Each task waits until a counter shows the event.
task automatic irq_fire(int b);
  longint count_before;
  longint count_after;
  case (b)
    IRQ_TIME_STEP: begin
      int steps = time_track.steps;
      host_arm_step(time_track.linear_ns + 20000, 2000);
      for (int i = 0; i < 20000 && time_track.steps == steps; i++) @(posedge clk);
      if (time_track.steps == steps) error("irq_sources: the armed step was not applied");
      repeat (3) @(posedge clk);
    end
    IRQ_CAN_POLICED: begin
      irq_counter(STAT_SET_CHANNEL, 1, DROP_POLICED, count_before);
      hand_over(1, 29'h222, 1'b0, 1'b0, 4'd2);
      wait_ns(3000);
      irq_counter(STAT_SET_CHANNEL, 1, DROP_POLICED, count_after);
      irq_counted(b, "channel 1 DROP_POLICED", count_before, count_after);
    end
    IRQ_BUFFER_REFUSED: begin
      irq_register(WINDOW_BUFFER, BUFFER_REFUSED, count_before);
      reg_write(WINDOW_BUFFER, BUFFER_ALPHA_SHIFT, 32'h8);
      count_after = count_before;
      for (int i = 0; i < 10 && count_after == count_before; i++) begin
        hand_over(1, 29'h333, 1'b0, 1'b1, 4'd15);
        wait_ns(3000);
        irq_register(WINDOW_BUFFER, BUFFER_REFUSED, count_after);
      end
      reg_write(WINDOW_BUFFER, BUFFER_ALPHA_SHIFT, 32'h0);
      irq_counted(b, "buffer REFUSED", count_before, count_after);
    end
    IRQ_RECORD_EXPIRED: begin
      irq_counter(STAT_SET_STREAM, IRQ_STREAM_EXPIRED, DROP_EXPIRED, count_before);
      hand_over(5, 29'h555, 1'b0, 1'b0, 4'd2);
      count_after = count_before;
      for (int i = 0; i < 30 && count_after == count_before; i++) begin
        wait_ns(10000);
        irq_counter(STAT_SET_STREAM, IRQ_STREAM_EXPIRED, DROP_EXPIRED, count_after);
      end
      irq_counted(b, "stream DROP_EXPIRED", count_before, count_after);
    end
    IRQ_FRER_TIMEOUT: begin
      irq_counter(STAT_SET_STREAM, IRQ_STREAM_TIMEOUT, kgw_rx_pkg::STAT_FRER_RESETS, count_before);
      irq_container(IRQ_STREAM_TIMEOUT, 16'(irq_fired[b] * 10), 0, 0);
      count_after = count_before;
      for (int i = 0; i < 20 && count_after == count_before; i++) begin
        wait_ns(5000);
        irq_counter(STAT_SET_STREAM, IRQ_STREAM_TIMEOUT, kgw_rx_pkg::STAT_FRER_RESETS, count_after);
      end
      irq_counted(b, "stream STAT_FRER_RESETS", count_before, count_after);
    end
    IRQ_FRER_ROGUE: begin
      irq_counter(STAT_SET_STREAM, IRQ_STREAM_ROGUE, kgw_rx_pkg::STAT_FRER_ROGUE, count_before);
      irq_container(IRQ_STREAM_ROGUE, 16'(1000 + 100 * (irq_fired[b] + 1)), 0, 0);
      wait_ns(3000);
      irq_counter(STAT_SET_STREAM, IRQ_STREAM_ROGUE, kgw_rx_pkg::STAT_FRER_ROGUE, count_after);
      irq_counted(b, "stream STAT_FRER_ROGUE", count_before, count_after);
    end
    IRQ_METER_RED: begin
      irq_counter(STAT_SET_STREAM, IRQ_STREAM_METER, DROP_METER_RED, count_before);
      irq_container(IRQ_STREAM_METER, 16'(irq_fired[b]), 0, 0, 0, 1, irq_port);
      wait_ns(3000);
      irq_counter(STAT_SET_STREAM, IRQ_STREAM_METER, DROP_METER_RED, count_after);
      irq_counted(b, $sformatf("stream DROP_METER_RED on port %s", irq_port ? "B" : "A"), count_before,
                  count_after);
    end
    IRQ_HOST_FRAME_DROP: begin
      irq_counter(STAT_SET_PORT, irq_port, DROP_CONGESTED, count_before);
      irq_host_out_stall(1'b1);
      count_after = count_before;
      for (int i = 0; i < 40 && count_after == count_before; i++) begin
        byte unsigned data[$];
        irq_ptp_bytes(i, data);
        rx_send(irq_port, data);
        wait_ns(1000);
        if (i % 4 == 3) irq_counter(STAT_SET_PORT, irq_port, DROP_CONGESTED, count_after);
      end
      irq_counter(STAT_SET_PORT, irq_port, DROP_CONGESTED, count_after);
      irq_counted(b, $sformatf("port %s DROP_CONGESTED", irq_port ? "B" : "A"), count_before, count_after);
      irq_host_out_stall(1'b0);
      wait_ns(10000);
    end
    IRQ_OVERSIZE: begin
      irq_counter(STAT_SET_PORT, irq_port, DROP_OVERSIZE, count_before);
      void'(host_send(host_frame(1 << irq_port, 2, 300)));
      host_wait_sent();
      wait_ns(3000);
      irq_counter(STAT_SET_PORT, irq_port, DROP_OVERSIZE, count_after);
      irq_counted(b, $sformatf("port %s DROP_OVERSIZE", irq_port ? "B" : "A"), count_before, count_after);
    end
    IRQ_CONTAINER_DISCARD: begin
      irq_register(WINDOW_UNPACKER, UNPACKER_DISCARDED, count_before);
      irq_container(IRQ_STREAM_DISCARD, 16'(irq_fired[b]), 0, 1, 0, 2);
      wait_ns(3000);
      irq_register(WINDOW_UNPACKER, UNPACKER_DISCARDED, count_after);
      irq_counted(b, "unpacker DISCARDED", count_before, count_after);
    end
    IRQ_CAN_LATE: begin
      irq_register(WINDOW_CAN_EGRESS, CAN_EGRESS_LATE_COUNT, count_before);
      irq_container(IRQ_STREAM_LATE, 16'(irq_fired[b]), 50000, 1);
      wait_ns(3000);
      irq_register(WINDOW_CAN_EGRESS, CAN_EGRESS_LATE_COUNT, count_after);
      irq_counted(b, "CAN egress LATE_COUNT", count_before, count_after);
    end
    IRQ_CAN_STALE_STATUS: begin
      irq_counter(STAT_SET_CHANNEL, 3, kgw_rx_pkg::STAT_STALE_STATUS, count_before);
      u_can.bus[3].controller.inject_status(4'd9, 1'b1);
      wait_ns(300);
      irq_counter(STAT_SET_CHANNEL, 3, kgw_rx_pkg::STAT_STALE_STATUS, count_after);
      irq_counted(b, "channel 3 STAT_STALE_STATUS", count_before, count_after);
    end
    IRQ_CAN_QUEUE_FULL: begin
      // Launch the records 100 us ahead, because copies that arrive after their launch are late and set the
      // CAN late bit as well
      irq_counter(STAT_SET_CHANNEL, IRQ_FULL_CHANNEL, DROP_TX_QUEUE_FULL, count_before);
      irq_container(IRQ_STREAM_FULL, 16'(irq_fired[b]), -IRQ_FULL_AHEAD_NS, 34, IRQ_FULL_CHANNEL);
      wait_ns(30_000);
      irq_counter(STAT_SET_CHANNEL, IRQ_FULL_CHANNEL, DROP_TX_QUEUE_FULL, count_after);
      irq_counted(b, "channel 4 DROP_TX_QUEUE_FULL", count_before, count_after);
    end
    IRQ_TIMESTAMP_REPORT: begin
      int started = irq_reports_started;
      void'(host_send(host_frame(1, 0, 80, 1'b1, 8'(irq_fired[b]))));
      for (int i = 0; i < 20000 && irq_reports_started == started; i++) @(posedge clk);
      if (irq_reports_started == started) error("irq_sources: no timestamp report started on host_out");
      else irq_fired[b]++;
      repeat (3) @(posedge clk);
    end
    IRQ_TIMESTAMP_LOST: begin
      // Poll until every report beyond the queue is lost, because port A's class 0 gate is closed for 20 us of
      // each cycle and may hold the frames past a fixed wait
      irq_register(WINDOW_HOST, HOST_TIMESTAMP_LOST, count_before);
      irq_host_out_stall(1'b1);
      for (int i = 0; i < IRQ_STAMPED_FRAMES; i++) void'(host_send(host_frame(1, 0, 64, 1'b1, 8'(100 + i))));
      host_wait_sent();
      count_after = count_before;
      for (int poll = 0; poll < 60 && count_after < count_before + IRQ_STAMPED_FRAMES - IRQ_REPORT_QUEUE; poll++) begin
        wait_ns(5000);
        irq_register(WINDOW_HOST, HOST_TIMESTAMP_LOST, count_after);
      end
      if (count_after != count_before + IRQ_STAMPED_FRAMES - IRQ_REPORT_QUEUE) begin
        error($sformatf("irq_sources: %0d reports lost of %0d made with host_out stalled, expected %0d",
                        count_after - count_before, IRQ_STAMPED_FRAMES, IRQ_STAMPED_FRAMES - IRQ_REPORT_QUEUE));
      end
      irq_counted(b, "host TIMESTAMP_LOST", count_before, count_after);
      irq_host_out_stall(1'b0);
      wait_ns(5000);
    end
    IRQ_HOST_IN_DROP: begin
      kgw_ref_host_pkg::ref_host_frame frame = host_frame(1, 0, 64);
      frame.header[3:0] = 4'd5;
      irq_counter(STAT_SET_PORT, 0, DROP_MALFORMED, count_before);
      void'(host_send(frame));
      host_wait_sent();
      wait_ns(2000);
      irq_counter(STAT_SET_PORT, 0, DROP_MALFORMED, count_after);
      irq_counted(b, "port A DROP_MALFORMED", count_before, count_after);
    end
    default: error($sformatf("irq_sources: no stimulus for bit %0d", b));
  endcase
endtask

// Bits whose events a stimulus may make besides its own
function automatic bit [IRQ_BITS-1:0] irq_side_bits(int b);
  bit [IRQ_BITS-1:0] bits = '0;
  case (b)
    IRQ_TIMESTAMP_LOST: bits[IRQ_TIMESTAMP_REPORT] = 1'b1;
    default: ;
  endcase
  return bits;
endfunction

// Bits with an exact set clock are followed by the monitor, the others are possible from the stimulus on
function automatic bit irq_exact(int b);
  return b == IRQ_TIME_STEP || b == IRQ_TIMESTAMP_REPORT;
endfunction

// Let trailing events of a stimulus settle, then take the possible bits back
task automatic irq_settle(bit [IRQ_BITS-1:0] bits);
  bit [IRQ_BITS-1:0] value;
  wait_ns(5000);
  irq_read(value);
  irq_possible &= ~bits;
endtask

// Fire one source with its enable off, then enable, clear and fire it again with its enable on
task automatic irq_check_source(int b);
  bit [IRQ_BITS-1:0] mask = IRQ_BITS'(1) << b;
  bit [IRQ_BITS-1:0] side = irq_side_bits(b);
  bit [IRQ_BITS-1:0] value;
  longint high_before;
  longint rise_before;
  $display("irq_sources: %s (bit %0d)%s", irq_name(b), b, irq_port ? " on port B" : "");

  // Event with the enable off and every other bit enabled
  irq_clear(IRQ_ALL);
  irq_read(value);
  irq_enable(IRQ_ALL & ~mask & ~side);
  high_before = irq_high_clocks;
  irq_possible |= side | (irq_exact(b) ? '0 : mask);
  irq_fire(b);
  irq_read(value);
  if (!value[b]) error($sformatf("irq_sources: %s not set after its event, IRQ_STATUS 0x%05h", irq_name(b), value));
  irq_settle(side | mask);
  if (irq_high_clocks != high_before) begin
    error($sformatf("irq_sources: irq high for %0d clocks with %s disabled", irq_high_clocks - high_before,
                    irq_name(b)));
  end

  // Enable the bit, so irq rises in the PREADY clock of the write
  irq_clear(side);
  irq_enable(mask);
  if (irq_rise_clock != irq_last_pready(GLOBAL_IRQ_ENABLE)) begin
    error($sformatf("irq_sources: %s enabled in clock %0d, irq rose in clock %0d", irq_name(b),
                    irq_last_pready(GLOBAL_IRQ_ENABLE), irq_rise_clock));
  end

  // Clear the bit, so irq falls in the PREADY clock of the write
  irq_clear(mask);
  irq_read(value);
  if (value != 0) error($sformatf("irq_sources: IRQ_STATUS 0x%05h after the clear of %s", value, irq_name(b)));

  // Event with the enable on
  rise_before = irq_rise_clock;
  irq_possible |= side | (irq_exact(b) ? '0 : mask);
  irq_fire(b);
  if (irq_rise_clock == rise_before) error($sformatf("irq_sources: irq did not rise for %s", irq_name(b)));
  if (b == IRQ_TIME_STEP && irq_rise_clock != irq_step_clock + 1) begin
    error($sformatf("irq_sources: time step shown in clock %0d, irq rose in clock %0d", irq_step_clock,
                    irq_rise_clock));
  end
  if (b == IRQ_TIMESTAMP_REPORT && irq_rise_clock != irq_report_clock + 1) begin
    error($sformatf("irq_sources: report header taken in clock %0d, irq rose in clock %0d", irq_report_clock,
                    irq_rise_clock));
  end
  irq_settle(side | mask);
  irq_clear(IRQ_ALL);
  irq_enable('0);
endtask

// Commit bits for a commit done, one done with refused writes, and a 17th staged write
task automatic irq_check_commit_bits();
  bit [IRQ_BITS-1:0] value;
  bit [31:0] status;
  bit [31:0] pause;
  bit slverr;
  longint commit_clock;
  $display("irq_sources: commit done, commit error and stage overflow bits");
  irq_clear(IRQ_ALL);
  irq_enable(IRQ_ALL);

  // Commit one write. Bit 16 sets in the first clock of pause_request low, COMMIT_PAUSE clocks after PREADY.
  table_write(TABLE_PACKER_STREAM, 200, '0);
  irq_possible[IRQ_COMMIT_DONE] = 1'b1;
  table_commit();
  host.read_ok(GLOBAL_COMMIT_PAUSE, pause);
  commit_clock = irq_last_pready(GLOBAL_COMMIT);
  irq_read(value);
  irq_possible[IRQ_COMMIT_DONE] = 1'b0;
  if (value != (IRQ_BITS'(1) << IRQ_COMMIT_DONE)) error($sformatf("irq_sources: IRQ_STATUS 0x%05h after a commit", value));
  if (irq_rise_clock != commit_clock + longint'(pause)) begin
    error($sformatf("irq_sources: COMMIT PREADY in clock %0d, pause %0d clocks, irq rose in clock %0d", commit_clock,
                    pause, irq_rise_clock));
  end else begin
    $display("irq_sources: COMMIT_DONE set %0d clocks after the COMMIT PREADY, as COMMIT_PAUSE reads", pause);
  end
  irq_fired[IRQ_COMMIT_DONE]++;
  irq_clear(IRQ_ALL);

  // Commit a refused write, a reservation above 1,792 cells
  table_write(TABLE_ACCOUNT, 200, 128'd2000);
  irq_possible[IRQ_COMMIT_DONE] = 1'b1;
  irq_possible[IRQ_COMMIT_ERROR] = 1'b1;
  host.write_ok(GLOBAL_COMMIT, 32'h1);
  do host.read_ok(GLOBAL_COMMIT_STATUS, status); while (status[0]);
  staged = 0;
  host.read_ok(GLOBAL_COMMIT_PAUSE, pause);
  commit_clock = irq_last_pready(GLOBAL_COMMIT);
  irq_read(value);
  irq_possible[IRQ_COMMIT_DONE] = 1'b0;
  irq_possible[IRQ_COMMIT_ERROR] = 1'b0;
  if (!status[2] || status[12:8] != 1) error($sformatf("irq_sources: COMMIT_STATUS 0x%08h after a refused write", status));
  if (value != (IRQ_BITS'(3) << IRQ_COMMIT_DONE)) begin
    error($sformatf("irq_sources: IRQ_STATUS 0x%05h after a commit with a refused write", value));
  end
  if (irq_rise_clock != commit_clock + longint'(pause)) begin
    error($sformatf("irq_sources: refused commit's PREADY in clock %0d, pause %0d, irq rose in clock %0d",
                    commit_clock, pause, irq_rise_clock));
  end
  irq_fired[IRQ_COMMIT_DONE]++;
  irq_fired[IRQ_COMMIT_ERROR]++;

  // Turn the enable off for bit 17 only, so the line follows bit 16 alone
  irq_enable(IRQ_ALL & ~(IRQ_BITS'(1) << IRQ_COMMIT_ERROR));
  irq_clear(IRQ_BITS'(1) << IRQ_COMMIT_DONE);
  irq_clear(IRQ_ALL);

  // A 17th staged write is refused and sets bit 18 in its PREADY clock
  irq_enable(IRQ_ALL);
  for (int n = 0; n < STAGE_DEPTH; n++) table_write(TABLE_PACKER_STREAM, 200 + n, '0);
  irq_overflow_armed = 1'b1;
  host.write(GLOBAL_TABLE_COMMAND, TABLE_STAGE, slverr);
  if (slverr) host.slverr_count--;
  else error("irq_sources: a 17th staged write was not refused");
  if (irq_overflow_armed) error("irq_sources: the monitor saw no refused TABLE_COMMAND");
  else if (irq_rise_clock != irq_overflow_clock) begin
    error($sformatf("irq_sources: 17th staged write's PREADY in clock %0d, irq rose in clock %0d",
                    irq_overflow_clock, irq_rise_clock));
  end
  irq_fired[IRQ_STAGE_OVERFLOW]++;
  irq_read(value);
  host.write_ok(GLOBAL_CONTROL, 32'h1);
  staged = 0;
  irq_clear(IRQ_ALL);
  irq_enable('0);
endtask

// Clear of a bit placed at clock offsets around a new event of that bit, with the bit set and enabled before.
// The event is a commit (bit 16 at the COMMIT PREADY plus COMMIT_PAUSE) or a time step (bit 0 in the clock
// after time_ns shows the stepped time). A clear in the event's clock or before it must leave the bit set.
task automatic irq_meet(int b);
  bit [IRQ_BITS-1:0] mask = IRQ_BITS'(1) << b;
  bit [IRQ_BITS-1:0] value;
  bit [31:0] word;
  longint apb_delay;
  longint event_delay;
  longint push_clock;
  int offsets[$] = '{-2, -1, 0, 1, 2};
  int placed_zero = 0;
  $display("irq_sources: clear of %s placed around a new event of it", irq_name(b));
  irq_clear(IRQ_ALL);
  irq_enable(mask);

  // Clocks from a queued access to its PREADY
  irq_wait_clock(irq_clock + 2);
  push_clock = irq_clock;
  host.write_ok(GLOBAL_SCRATCH_ADDRESS, 32'h5A5A);
  apb_delay = irq_last_pready(GLOBAL_SCRATCH_ADDRESS) - push_clock;

  // Clocks from the start of the event to its bit, measured once
  irq_possible[b] = (b != IRQ_TIME_STEP);
  irq_meet_event(b, apb_delay, 0, 1'b0, push_clock, event_delay);
  irq_read(value);
  irq_possible[b] = 1'b0;
  if (!value[b]) error($sformatf("irq_sources: %s not set by the calibrating event", irq_name(b)));
  $display("irq_sources: %s set %0d clocks after its event was started, access PREADY %0d clocks after queueing",
           irq_name(b), event_delay, apb_delay);

  foreach (offsets[k]) begin
    longint set_clock;
    longint clear_clock;
    int placed;
    bit kept;
    irq_read(value);
    if (!value[b]) begin
      error($sformatf("irq_sources: %s not set before the trial at offset %0d", irq_name(b), offsets[k]));
      continue;
    end
    irq_trace.delete();
    irq_tracing = 1'b1;
    irq_possible[b] = (b != IRQ_TIME_STEP);
    irq_meet_event(b, apb_delay, event_delay + offsets[k], 1'b1, set_clock, clear_clock);
    irq_tracing = 1'b0;
    placed = int'(clear_clock - set_clock);
    irq_read(value);
    irq_possible[b] = 1'b0;
    kept = value[b];
    $display("irq_sources: %s set in clock %0d, cleared in clock %0d (offset %0d): bit %s", irq_name(b), set_clock,
             clear_clock, placed, kept ? "kept" : "cleared");
    if (placed == 0) placed_zero++;
    if (kept != (placed <= 0)) begin
      error($sformatf("irq_sources: %s set in clock %0d and cleared in clock %0d, the bit was %s", irq_name(b),
                      set_clock, clear_clock, kept ? "kept" : "cleared"));
    end

    // Check the line. It is low from the clear to the event when the clear comes first, and high throughout
    // when they meet.
    for (longint c = clear_clock - 3; c <= clear_clock + 3; c++) begin
      bit want;
      if (!irq_trace.exists(c)) continue;
      if (placed < 0) want = (c < clear_clock) || (c >= set_clock);
      else if (placed == 0) want = 1'b1;
      else want = (c < clear_clock);
      if (irq_trace[c] != want) begin
        error($sformatf("irq_sources: %s trial at offset %0d: irq %0d in clock %0d, expected %0d", irq_name(b),
                        placed, irq_trace[c], c, want));
      end
    end

    // Set the bit again for the next trial
    if (!kept) begin
      irq_possible[b] = (b != IRQ_TIME_STEP);
      irq_meet_event(b, apb_delay, 0, 1'b0, set_clock, clear_clock);
      irq_read(value);
      irq_possible[b] = 1'b0;
    end
  end
  if (placed_zero == 0) error($sformatf("irq_sources: no clear of %s could be placed in its event's clock", irq_name(b)));
  irq_clear(IRQ_ALL);
  irq_enable('0);
endtask

// Start one event of bit 0 or 16. With place_clear, queue a clear of the bit so that its PREADY comes
// clear_after clocks after the event was started, and return the clock the bit was set in and the clear's
// PREADY clock. Without it, return the start clock and the clocks from it to the set.
task automatic irq_meet_event(int b, longint apb_delay, longint clear_after, bit place_clear, output longint first,
                              output longint second);
  bit [IRQ_BITS-1:0] mask = IRQ_BITS'(1) << b;
  bit [31:0] word;
  longint start;
  longint set_clock;
  longint clear_clock = -1;
  if (b == IRQ_COMMIT_DONE) begin
    int id;
    apb_response_t response;
    table_write(TABLE_PACKER_STREAM, 201, '0);
    table_write(TABLE_PACKER_STREAM, 202, '0);
    irq_wait_clock(irq_clock + 2);
    start = irq_clock;
    id = irq_queue(1'b1, GLOBAL_COMMIT, 32'h1);
    if (place_clear) begin
      irq_wait_clock(start + clear_after - apb_delay);
      void'(irq_queue(1'b1, GLOBAL_IRQ_STATUS, 32'(mask)));
    end
    host.wait_access(id, response);
    do host.read_ok(GLOBAL_COMMIT_STATUS, word); while (word[0]);
    staged = 0;
    host.read_ok(GLOBAL_COMMIT_PAUSE, word);
    set_clock = irq_last_pready(GLOBAL_COMMIT) + longint'(word);
    irq_fired[b]++;
  end else begin
    // Arm a step 3 us ahead and start from the first clock whose time is 30 ns short of the target, a fixed
    // number of clocks before the step shows on time_ns
    longint target = time_track.linear_ns + 3000;
    longint steps = time_track.steps;
    host_arm_step(target, 1000);
    while (time_track.linear_ns < target - 30) @(negedge clk);
    start = irq_clock;
    if (place_clear) begin
      irq_wait_clock(start + clear_after - apb_delay);
      void'(irq_queue(1'b1, GLOBAL_IRQ_STATUS, 32'(mask)));
    end
    for (int i = 0; i < 2000 && time_track.steps == steps; i++) @(posedge clk);
    repeat (10) @(posedge clk);
    set_clock = irq_step_clock + 1;
    irq_fired[b]++;
  end
  if (place_clear) begin
    repeat (10) @(posedge clk);
    clear_clock = irq_last_pready(GLOBAL_IRQ_STATUS);
    first = set_clock;
    second = clear_clock;
  end else begin
    first = start;
    second = set_clock - start;
  end
endtask

// Start a time step, a commit and a stale status of channel 3, each where asked, from a common start clock.
// The step's start is the first clock whose time is IRQ_TRIO_LEAD_NS short of the armed target, and the commit
// and the status follow at the given clocks after it, with no wait for an offset of 0. Returns the start clock.
localparam longint IRQ_TRIO_LEAD_NS = 900;

task automatic irq_trio(bit step, bit commit, bit stale, longint commit_after, longint stale_after,
                        output longint start);
  bit [31:0] word;
  int id;
  apb_response_t response;
  longint steps = time_track.steps;
  if (commit) table_write(TABLE_PACKER_STREAM, 203, '0);
  if (step) begin
    longint target = time_track.linear_ns + 5000;
    host_arm_step(target, 1000);
    while (time_track.linear_ns < target - IRQ_TRIO_LEAD_NS) @(negedge clk);
  end else begin
    irq_wait_clock(irq_clock + 2);
  end
  start = irq_clock;
  fork
    if (commit) begin
      while (irq_clock < start + commit_after) @(negedge clk);
      id = irq_queue(1'b1, GLOBAL_COMMIT, 32'h1);
      host.wait_access(id, response);
      do host.read_ok(GLOBAL_COMMIT_STATUS, word); while (word[0]);
      staged = 0;
      irq_fired[IRQ_COMMIT_DONE]++;
    end
    if (stale) begin
      while (irq_clock < start + stale_after) @(negedge clk);
      u_can.bus[3].controller.inject_status(4'd9, 1'b1);
      irq_fired[IRQ_CAN_STALE_STATUS]++;
    end
    if (step) begin
      for (int i = 0; i < 4000 && time_track.steps == steps; i++) @(posedge clk);
      if (time_track.steps == steps) error("irq_sources: the armed step was not applied");
      irq_fired[IRQ_TIME_STEP]++;
    end
  join
  repeat (20) @(posedge clk);
endtask

// Events of the time base, the register unit and CAN egress set their bits in one clock. Each source's clocks
// from its start to its bit are measured alone, then all three are started so that their bits meet, with one
// bit enabled at a time and then all three.
task automatic irq_check_coincident();
  int order[$] = '{IRQ_TIME_STEP, IRQ_COMMIT_DONE, IRQ_CAN_STALE_STATUS};
  bit [IRQ_BITS-1:0] all_three = '0;
  longint delay[int];
  longint start;
  longint commit_after;
  longint stale_after;
  bit [IRQ_BITS-1:0] value;
  $display("irq_sources: a time step, a commit and a stale CAN status setting their bits in one clock");
  foreach (order[k]) all_three[order[k]] = 1'b1;
  irq_possible[IRQ_COMMIT_DONE] = 1'b1;
  irq_possible[IRQ_CAN_STALE_STATUS] = 1'b1;

  // Measure each source twice with only its bit enabled, where the rise of irq is the set clock
  foreach (order[k]) begin
    int b = order[k];
    longint measured[2];
    for (int n = 0; n < 2; n++) begin
      longint rise_before;
      irq_clear(IRQ_ALL);
      irq_enable(IRQ_BITS'(1) << b);
      rise_before = irq_rise_clock;
      irq_trio(b == IRQ_TIME_STEP, b == IRQ_COMMIT_DONE, b == IRQ_CAN_STALE_STATUS, 0, 0, start);
      if (irq_rise_clock == rise_before) error($sformatf("irq_sources: irq did not rise for %s alone", irq_name(b)));
      measured[n] = irq_rise_clock - start;
    end
    $display("irq_sources: %s set %0d and %0d clocks after its start", irq_name(b), measured[0], measured[1]);
    if (measured[0] != measured[1]) begin
      error($sformatf("irq_sources: %s set %0d and then %0d clocks after the same start", irq_name(b), measured[0],
                      measured[1]));
    end
    delay[b] = measured[1];
  end
  commit_after = delay[IRQ_TIME_STEP] - delay[IRQ_COMMIT_DONE];
  stale_after = delay[IRQ_TIME_STEP] - delay[IRQ_CAN_STALE_STATUS];
  if (commit_after < 0 || stale_after < 0) begin
    error($sformatf("irq_sources: the step's %0d clocks leave no room for the commit's %0d or the status's %0d",
                    delay[IRQ_TIME_STEP], delay[IRQ_COMMIT_DONE], delay[IRQ_CAN_STALE_STATUS]));
    return;
  end

  // All three started together, first with one bit enabled at a time, then with all three
  for (int k = 0; k <= order.size(); k++) begin
    bit [IRQ_BITS-1:0] enabled = (k < order.size()) ? (IRQ_BITS'(1) << order[k]) : all_three;
    longint rise_before;
    irq_clear(IRQ_ALL);
    irq_enable(enabled);
    rise_before = irq_rise_clock;
    irq_trio(1'b1, 1'b1, 1'b1, commit_after, stale_after, start);
    irq_read(value);
    $display("irq_sources: events together with enable 0x%05h: irq rose %0d clocks after the start, IRQ_STATUS 0x%05h",
             enabled, irq_rise_clock - start, value);
    if (irq_rise_clock == rise_before || irq_rise_clock != start + delay[IRQ_TIME_STEP]) begin
      error($sformatf("irq_sources: with enable 0x%05h irq rose in clock %0d, the bits met in clock %0d", enabled,
                      irq_rise_clock, start + delay[IRQ_TIME_STEP]));
    end
    if (value != all_three) begin
      error($sformatf("irq_sources: IRQ_STATUS 0x%05h after three events in one clock, expected 0x%05h", value,
                      all_three));
    end
  end

  // One write clears the three bits
  irq_clear(all_three);
  irq_read(value);
  if (value != 0 || irq !== 1'b0) begin
    error($sformatf("irq_sources: IRQ_STATUS 0x%05h and irq %b after clearing the three bits", value, irq));
  end
  irq_possible[IRQ_COMMIT_DONE] = 1'b0;
  irq_possible[IRQ_CAN_STALE_STATUS] = 1'b0;
  irq_enable('0);
endtask

// Reset in mid-traffic with bits set and enabled, and an IRQ_STATUS read waiting through the init sweep
task automatic irq_check_reset();
  bit [IRQ_BITS-1:0] value;
  bit [31:0] word;
  int id;
  apb_response_t response;
  bit stop = 1'b0;
  $display("irq_sources: reset in mid-traffic with bits set and enabled");
  irq_clear(IRQ_ALL);
  irq_enable(IRQ_ALL);
  irq_possible = IRQ_ALL;
  fork
    while (!stop) begin
      hand_over(1, 29'h222, 1'b0, 1'b0, 4'd2);
      irq_container(IRQ_STREAM_ROGUE, 16'($urandom), 0, 0);
      irq_container(IRQ_STREAM_LATE, 16'($urandom), 50000, 1);
      void'(host_send(host_frame(1, 0, 200, 1'b1, 8'($urandom))));
      wait_ns(2000);
    end
  join_none
  wait_ns(20000);
  irq_read(value);
  $display("irq_sources: IRQ_STATUS 0x%05h before the reset", value);
  if ($countones(value) < 3) error($sformatf("irq_sources: only bits 0x%05h set before the reset", value));

  // Reset, then a read that waits with PREADY low until the sweep has ended
  stop = 1'b1;
  irq_possible = '0;
  irq_possible[IRQ_CAN_STALE_STATUS] = 1'b1;
  reset_block();
  id = irq_queue(1'b0, GLOBAL_IRQ_STATUS, 32'h0);
  host.wait_access(id, response);
  if (response.rdata != 0) error($sformatf("irq_sources: IRQ_STATUS reads 0x%08h after the sweep", response.rdata));
  if (response.wait_clocks < 1000) error($sformatf("irq_sources: the read after reset waited only %0d clocks",
                                                   response.wait_clocks));
  $display("irq_sources: IRQ_STATUS read 0x%0h after waiting %0d clocks through the init sweep", response.rdata,
           response.wait_clocks);
  host.read_ok(GLOBAL_STATUS, word);
  if (!word[0]) error($sformatf("irq_sources: STATUS 0x%08h after the first access", word));
  host.read_ok(GLOBAL_IRQ_ENABLE, word);
  if (word != 0) error($sformatf("irq_sources: IRQ_ENABLE reads 0x%08h after reset", word));
  if (irq !== 1'b0) error("irq_sources: irq high after reset");
  irq_check_first_clock();
endtask

// Second reset in mid-traffic, with an IRQ_STATUS read whose access phase starts in the first operational
// clock. The sweep length of the first reset places it.
task automatic irq_check_first_clock();
  bit [IRQ_BITS-1:0] value;
  bit [31:0] word;
  longint sweep_clocks = irq_operational_clock - irq_release_clock;
  longint apb_delay;
  longint push_clock;
  longint first_clock;
  longint access_clock;
  longint pready_clock;
  int id;
  apb_response_t response;
  bit stop = 1'b0;
  $display("irq_sources: reset in mid-traffic, then an IRQ_STATUS read in the first clock after the %0d-clock sweep",
           sweep_clocks);

  // Clocks from a queued access to its PREADY
  irq_wait_clock(irq_clock + 2);
  push_clock = irq_clock;
  host.write_ok(GLOBAL_SCRATCH_ADDRESS, 32'h5A5A);
  irq_wait_clock(irq_clock + 1);
  apb_delay = irq_last_pready(GLOBAL_SCRATCH_ADDRESS) - push_clock;

  // Set bits by a commit, a stale status and timestamp reports of host frames through open gates
  irq_enable(IRQ_ALL);
  irq_possible = IRQ_ALL;
  table_commit();
  u_can.bus[3].controller.inject_status(4'd9, 1'b1);
  fork
    while (!stop) begin
      void'(host_send(host_frame(1, 0, 200, 1'b1, 8'($urandom))));
      wait_ns(2000);
    end
  join_none
  wait_ns(20000);
  irq_read(value);
  $display("irq_sources: IRQ_STATUS 0x%05h before the second reset", value);
  if ($countones(value) < 3) error($sformatf("irq_sources: only bits 0x%05h set before the second reset", value));
  if (irq !== 1'b1) error("irq_sources: irq low before the second reset with bits set and enabled");

  // Reset, then queue the read so that its access phase starts in the first operational clock
  stop = 1'b1;
  irq_possible = '0;
  irq_possible[IRQ_CAN_STALE_STATUS] = 1'b1;
  // Wait a clock after the reset, so that the monitor has taken the release
  reset_block();
  irq_wait_clock(irq_clock + 1);
  first_clock = irq_release_clock + sweep_clocks;
  irq_wait_clock(first_clock - apb_delay + 1);
  id = irq_queue(1'b0, GLOBAL_IRQ_STATUS, 32'h0);
  host.wait_access(id, response);
  irq_wait_clock(irq_clock + 1);
  pready_clock = irq_last_pready(GLOBAL_IRQ_STATUS);
  access_clock = irq_access_clock[$];
  $display("irq_sources: first operational clock %0d, IRQ_STATUS read 0x%0h, access phase from clock %0d, PREADY in %0d",
           irq_operational_clock, response.rdata, access_clock, pready_clock);
  if (irq_operational_clock != first_clock) begin
    error($sformatf("irq_sources: the second sweep ended in clock %0d, the first one's length gives %0d",
                    irq_operational_clock, first_clock));
  end
  if (access_clock != irq_operational_clock) begin
    error($sformatf("irq_sources: read's access phase started in clock %0d, the first operational clock is %0d",
                    access_clock, irq_operational_clock));
  end
  if (pready_clock != irq_operational_clock + 1) begin
    error($sformatf("irq_sources: read in the first operational clock %0d completed in clock %0d",
                    irq_operational_clock, pready_clock));
  end
  if (response.slverr) error("irq_sources: the first-clock IRQ_STATUS read was refused");
  if (response.rdata != 0) error($sformatf("irq_sources: IRQ_STATUS reads 0x%08h in the first clock", response.rdata));
  host.read_ok(GLOBAL_IRQ_ENABLE, word);
  if (word != 0) error($sformatf("irq_sources: IRQ_ENABLE reads 0x%08h after the second reset", word));
  if (irq !== 1'b0) error("irq_sources: irq high after the second reset");
endtask

// Configuration of every stimulus
task automatic irq_configure();
  ref_stream entry;
  ref_gate_entry entries[$];
  kgw_rx_pkg::rx_filter filter;
  kgw_rx_pkg::rx_meter meter = new();
  longint offsets[$] = '{30000};
  int streams[$] = '{IRQ_STREAM_EXPIRED};
  longint base;
  byte unsigned filler[$];

  // Receive model for the table helpers only, because the frames here are checked by their counters
  if (rx == null) rx = new();
  rx.reset();
  for (int k = 0; k < 60; k++) filler.push_back((k < 6) ? 8'h02 : (k == 12) ? 8'h08 : 8'h00);
  for (int p = 0; p < PORTS; p++) for (int lane = 0; lane < 2; lane++) rx_send(p, filler, lane == 0);
  for (int c = 0; c < CHANNELS; c++) begin
    u_can.bus[c].set_rates(1.0e6, 8.0e6);
    u_can.bus[c].start();
  end
  host.vif.out_stall_percent = 0;
  host.vif.in_gap_percent = 0;
  host_resync();

  // CAN ingress: a policed rule, a stream without a slot, and a stream whose records expire
  irq_possible[IRQ_COMMIT_DONE] = 1'b1;
  set_policer(IRQ_POLICER, 0, 0);
  for (int s = IRQ_STREAM_POLICED; s <= IRQ_STREAM_EXPIRED; s++) begin
    entry = make_stream(s, 2'b01);
    if (s == IRQ_STREAM_EXPIRED) entry.max_age = 2000;
    set_stream(s, entry);
  end
  add_exact_rule(1, 1'b0, 29'h222, stream_action(IRQ_STREAM_POLICED, '0, IRQ_POLICER));
  add_exact_rule(1, 1'b0, 29'h333, stream_action(IRQ_STREAM_REFUSED));
  add_exact_rule(5, 1'b0, 29'h555, stream_action(IRQ_STREAM_EXPIRED));

  // Receive streams on port A, and the metered stream on port B as well
  rx_identify(1, rx_destination(IRQ_STREAM_METER), rx_vid(IRQ_STREAM_METER), IRQ_STREAM_METER);
  filter = rx_open_filter();
  filter.meter_enable = 1'b1;
  filter.meter = IRQ_METER;
  rx_set_filter(1, IRQ_STREAM_METER, filter);
  rx_set_meter(1, IRQ_METER, meter);
  for (int s = IRQ_STREAM_METER; s <= IRQ_STREAM_FULL; s++) begin
    if (s == IRQ_STREAM_REFUSED || s == IRQ_STREAM_EXPIRED) continue;
    rx_identify(0, rx_destination(s), rx_vid(s), s);
    filter = rx_open_filter();
    if (s == IRQ_STREAM_METER) begin
      filter.meter_enable = 1'b1;
      filter.meter = IRQ_METER;
    end
    rx_set_filter(0, s, filter);
  end
  rx_set_meter(0, IRQ_METER, meter);
  rx_set_frer(IRQ_STREAM_ROGUE, 1'b1, 4, 0);
  rx_set_frer(IRQ_STREAM_TIMEOUT, 1'b1, 4, 3);
  rx_set_map(IRQ_STREAM_ROGUE, 6'b000000, 1000);
  rx_set_map(IRQ_STREAM_TIMEOUT, 6'b000000, 1000);
  rx_set_map(IRQ_STREAM_LATE, 6'b000100, 1000);
  rx_set_map(IRQ_STREAM_DISCARD, 6'b000100, 1000);
  rx_set_map(IRQ_STREAM_FULL, 6'(1 << IRQ_FULL_CHANNEL), 1000);

  // Class 2 of each port takes frames of up to 200 bytes
  host_set_class(0, 2, 1'b0, 200);
  host_set_class(1, 2, 1'b0, 200);
  table_commit();

  // Channel 4 keeps no backlog and sends none, so frames past its 32 queue entries are dropped
  reg_write(WINDOW_CAN_EGRESS, CAN_EGRESS_BACKLOG_CAP_0 + IRQ_FULL_CHANNEL, 32'h0);
  rx.backlog_limit[IRQ_FULL_CHANNEL] = 0;
  reg_write(WINDOW_CAN_EGRESS, EGRESS_CONTROL, 32'(6'h3F & ~(6'h1 << IRQ_FULL_CHANNEL)));

  // Rogue stream, whose first frame is taken and sets the recovery number to 1,000
  irq_container(IRQ_STREAM_ROGUE, 16'd1000, 0, 0);

  // Port A runs one slot a cycle for the expiring stream
  start_port(0, 125000, 10000, offsets, streams, 20000, time_track.linear_ns + 60000, base);
  wait_until_ns(base);
  wait_ns(10000);
  irq_possible[IRQ_COMMIT_DONE] = 1'b0;
  irq_clear(IRQ_ALL);
endtask

task automatic test_irq_sources();
  int sources[$] = '{IRQ_CAN_POLICED, IRQ_BUFFER_REFUSED, IRQ_RECORD_EXPIRED, IRQ_FRER_TIMEOUT, IRQ_FRER_ROGUE,
                     IRQ_METER_RED, IRQ_HOST_FRAME_DROP, IRQ_OVERSIZE, IRQ_CONTAINER_DISCARD, IRQ_CAN_LATE,
                     IRQ_CAN_STALE_STATUS, IRQ_CAN_QUEUE_FULL, IRQ_TIMESTAMP_REPORT, IRQ_TIMESTAMP_LOST,
                     IRQ_HOST_IN_DROP};
  int port_sources[$] = '{IRQ_METER_RED, IRQ_HOST_FRAME_DROP, IRQ_OVERSIZE};
  $display("irq_sources: every interrupt bit made to fire at the ports, with its enable off and on");
  bring_up();
  host.idle_percent = 0;
  watchdog_clocks = 4_000_000;
  irq_watch = 1'b1;

  // Register bits and time steps, before any schedule runs
  irq_check_commit_bits();
  irq_meet(IRQ_COMMIT_DONE);
  irq_steps_expected = 1'b1;
  irq_check_source(IRQ_TIME_STEP);
  irq_meet(IRQ_TIME_STEP);
  irq_check_coincident();
  irq_steps_expected = 1'b0;

  // Unit events
  irq_configure();
  foreach (sources[i]) irq_check_source(sources[i]);

  // Events of the sources that either port makes, on port B
  irq_port = 1;
  foreach (port_sources[i]) irq_check_source(port_sources[i]);
  irq_port = 0;

  irq_check_reset();
  for (int b = 0; b < IRQ_BITS; b++) $display("irq_sources: %s fired %0d times", irq_name(b), irq_fired[b]);
  $display("irq_sources: irq compared with the model in %0d clocks, high in %0d", irq_clocks_checked,
           irq_high_clocks);
  irq_watch = 1'b0;
endtask
