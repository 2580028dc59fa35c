// Host models

package host_types_pkg;
  timeunit 1ns; timeprecision 1ps;

  typedef struct {
    int          id;
    bit          write;
    logic [15:0] address;
    logic [31:0] wdata;
    logic [3:0]  strobe;
    logic [2:0]  prot;
    int          idle_before;
  } apb_request_t;

  typedef struct {
    logic [31:0] rdata;
    bit          slverr;
    int          wait_clocks;
    real         done_ns;
  } apb_response_t;

  typedef struct {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        last;
    int          serial;
  } stream_beat_t;

  typedef struct {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        last;
    real         sim_ns;
    logic [31:0] block_ns;
  } stream_taken_t;

  // Called by the host interface on the clock, so that no thread waits on it
  virtual class host_listener;
    virtual function void in_taken(stream_taken_t taken);
    endfunction

    virtual function void out_taken(stream_taken_t taken);
    endfunction
  endclass

endpackage

// APB and host stream pins, driven and sampled on the clock
interface host_if (
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;
  import host_types_pkg::*;

  typedef enum {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  logic        rst_n;
  logic [31:0] time_ns;

  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0]  pstrb = '0;
  logic [2:0]  pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  logic [31:0] in_tdata = '0;
  logic [3:0]  in_tkeep = '0;
  logic        in_tlast = 1'b0;
  logic        in_tvalid = 1'b0;
  logic        in_tready;

  logic [31:0] out_tdata;
  logic [3:0]  out_tkeep;
  logic        out_tlast;
  logic        out_tvalid;
  logic        out_tready = 1'b0;

  // Settings
  int          pready_timeout = 10000;
  int          in_gap_percent = 0;
  int          out_stall_percent = 0;

  apb_request_t  apb_requests[$];
  apb_response_t apb_responses[int];
  event          apb_event;
  apb_state_e    apb_state = APB_IDLE;
  int            apb_idle_left = 0;
  bit            apb_idle_done = 1'b0;
  int            apb_wait_clocks = 0;
  int            apb_timeouts = 0;

  stream_beat_t  in_queue[$];
  host_listener  listener;
  bit [31:0]     stall_state = 32'h9E37_79B9;

  function automatic bit roll(int percent);
    if (percent <= 0) return 1'b1;
    stall_state ^= stall_state << 13;
    stall_state ^= stall_state >> 17;
    stall_state ^= stall_state << 5;
    return (stall_state % 100) >= percent;
  endfunction

  function automatic void drive_setup(apb_request_t request);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= request.write;
    paddr <= request.address;
    pwdata <= request.write ? request.wdata : 32'h0;
    pstrb <= request.write ? request.strobe : 4'h0;
    pprot <= request.prot;
  endfunction

  // Drive APB accesses, each after an optional idle gap
  always @(posedge clk) begin
    case (apb_state)
      APB_IDLE: begin
        if (psel !== 1'b0) psel <= 1'b0;
        if (penable !== 1'b0) penable <= 1'b0;
        if (apb_idle_left > 0) begin
          apb_idle_left--;
        end else if (apb_requests.size() > 0) begin
          if (!apb_idle_done && apb_requests[0].idle_before > 0) begin
            apb_idle_left = apb_requests[0].idle_before - 1;
            apb_idle_done = 1'b1;
          end else begin
            drive_setup(apb_requests[0]);
            apb_idle_done = 1'b0;
            apb_state = APB_SETUP;
          end
        end
      end
      APB_SETUP: begin
        penable <= 1'b1;
        apb_wait_clocks = 0;
        apb_state = APB_ACCESS;
      end
      APB_ACCESS: begin
        if (pready === 1'b1) begin
          apb_response_t response;
          response.rdata = prdata;
          response.slverr = (pslverr === 1'b1);
          response.wait_clocks = apb_wait_clocks;
          response.done_ns = $realtime;
          apb_responses[apb_requests[0].id] = response;
          void'(apb_requests.pop_front());
          ->apb_event;
          if (apb_requests.size() > 0 && apb_requests[0].idle_before == 0) begin
            drive_setup(apb_requests[0]);
            apb_state = APB_SETUP;
          end else begin
            psel <= 1'b0;
            penable <= 1'b0;
            apb_state = APB_IDLE;
          end
        end else begin
          apb_wait_clocks++;
          if (apb_wait_clocks == pready_timeout) begin
            apb_timeouts++;
            $display("ERROR host: pready low for %0d clocks at address 0x%04h at %0t", pready_timeout,
                     apb_requests[0].address, $realtime);
          end
        end
      end
      default: apb_state = APB_IDLE;
    endcase
  end

  // Host stream into the block, with random gaps
  always @(posedge clk) begin
    if (in_tvalid === 1'b1 || in_queue.size() > 0) begin
      bit moved;
      moved = (in_tvalid === 1'b1) && (in_tready === 1'b1) && (rst_n === 1'b1);
      if (moved) begin
        stream_taken_t taken;
        taken.data = in_tdata;
        taken.keep = in_tkeep;
        taken.last = in_tlast;
        taken.sim_ns = $realtime;
        taken.block_ns = time_ns;
        void'(in_queue.pop_front());
        if (listener != null) listener.in_taken(taken);
      end
      if (moved || in_tvalid !== 1'b1) begin
        if (in_queue.size() > 0 && roll(in_gap_percent)) begin
          in_tvalid <= 1'b1;
          in_tdata <= in_queue[0].data;
          in_tkeep <= in_queue[0].keep;
          in_tlast <= in_queue[0].last;
        end else begin
          in_tvalid <= 1'b0;
        end
      end
    end
  end

  // Host stream out of the block, with random stalls
  always @(posedge clk) begin
    if (out_tvalid === 1'b1 && out_tready === 1'b1) begin
      stream_taken_t taken;
      taken.data = out_tdata;
      taken.keep = out_tkeep;
      taken.last = out_tlast;
      taken.sim_ns = $realtime;
      taken.block_ns = time_ns;
      if (listener != null) listener.out_taken(taken);
    end
    out_tready <= roll(out_stall_percent);
  end

endinterface

package host_bfm_pkg;
  timeunit 1ns; timeprecision 1ps;
  import host_types_pkg::*;

  // Message seen on a host stream
  class host_message;
    byte unsigned data[$];
    real          first_ns;
    real          last_ns;
    bit [31:0]    last_block_ns;
  endclass

  // Global registers used by the table helpers (Register unit chapter, section Global registers)
  class table_access_map;
    int        status_address = 'h008;
    int        control_address = 'h00C;
    int        select_address = 'h040;
    int        index_address = 'h044;
    int        data_address[4] = '{'h048, 'h04C, 'h050, 'h054};
    int        command_address = 'h058;
    int        table_status_address = 'h05C;
    int        commit_address = 'h060;
    int        commit_status_address = 'h064;
    bit [31:0] read_command = 1;
    bit [31:0] stage_command = 2;
    bit [31:0] direct_command = 3;
    bit [31:0] init_done_mask = 32'h1;
    bit [31:0] commit_busy_mask = 32'h1;
    bit [31:0] commit_error_mask = 32'h4;

    // Check that every address is set. The defaults are those of the registers chapter.
    function bit known();
      return select_address >= 0 && index_address >= 0 && command_address >= 0 && commit_address >= 0
             && commit_status_address >= 0 && status_address >= 0 && data_address[0] >= 0;
    endfunction
  endclass

  class host_bfm extends host_listener;
    virtual host_if  vif;
    table_access_map map;
    int              next_id;
    int              idle_percent = 30;
    int              idle_max = 4;
    int              slverr_count;
    int              last_refused;
    host_message     sent[$];
    host_message     received[$];
    mailbox #(host_message) received_mailbox;
    host_message     out_open;
    int              in_index;

    function new(virtual host_if vif);
      this.vif = vif;
      vif.listener = this;
      map = new();
    endfunction

    function int queue_access(bit write, bit [15:0] address, bit [31:0] wdata, bit [3:0] strobe);
      apb_request_t request;
      request.id = next_id++;
      request.write = write;
      request.address = address;
      request.wdata = wdata;
      request.strobe = strobe;
      request.prot = 3'b000;
      request.idle_before = ($urandom_range(99) < idle_percent) ? $urandom_range(idle_max, 1) : 0;
      vif.apb_requests.push_back(request);
      return request.id;
    endfunction

    task wait_access(int id, output apb_response_t response);
      while (!vif.apb_responses.exists(id)) @(vif.apb_event);
      response = vif.apb_responses[id];
      vif.apb_responses.delete(id);
      if (response.slverr) slverr_count++;
    endtask

    task write(bit [15:0] address, bit [31:0] data, output bit slverr);
      apb_response_t response;
      wait_access(queue_access(1'b1, address, data, 4'hF), response);
      slverr = response.slverr;
    endtask

    task write_strobe(bit [15:0] address, bit [31:0] data, bit [3:0] strobe, output bit slverr);
      apb_response_t response;
      wait_access(queue_access(1'b1, address, data, strobe), response);
      slverr = response.slverr;
    endtask

    task read(bit [15:0] address, output bit [31:0] data, output bit slverr);
      apb_response_t response;
      wait_access(queue_access(1'b0, address, '0, 4'h0), response);
      data = response.rdata;
      slverr = response.slverr;
    endtask

    // Write that must succeed
    task write_ok(bit [15:0] address, bit [31:0] data);
      bit slverr;
      write(address, data, slverr);
      if (slverr) $display("ERROR host: write of 0x%08h to 0x%04h returned pslverr", data, address);
    endtask

    task read_ok(bit [15:0] address, output bit [31:0] data);
      bit slverr;
      read(address, data, slverr);
      if (slverr) $display("ERROR host: read of 0x%04h returned pslverr", address);
    endtask

    // Select a table and an index, then load the four data words
    task table_setup(int table_id, int index, bit [127:0] entry, bit with_data, output bit any_error);
      bit slverr;
      write(16'(map.select_address), 32'(table_id), slverr);
      any_error = slverr;
      write(16'(map.index_address), 32'(index), slverr);
      any_error |= slverr;
      if (with_data) begin
        for (int word = 0; word < 4; word++) begin
          write(16'(map.data_address[word]), entry[32*word+:32], slverr);
          any_error |= slverr;
        end
      end
    endtask

    // Stage a write to a lookup table. ok is low when the block refuses it.
    task table_stage(int table_id, int index, bit [127:0] entry, output bit ok);
      bit slverr;
      bit any_error;
      table_setup(table_id, index, entry, 1'b1, any_error);
      write(16'(map.command_address), map.stage_command, slverr);
      ok = !(any_error || slverr);
    endtask

    // Write a calendar or gate list entry into its admin bank
    task table_write_direct(int table_id, int index, bit [127:0] entry, output bit ok);
      bit slverr;
      bit any_error;
      table_setup(table_id, index, entry, 1'b1, any_error);
      write(16'(map.command_address), map.direct_command, slverr);
      ok = !(any_error || slverr);
    endtask

    task table_read(int table_id, int index, output bit [127:0] entry, output bit ok);
      bit slverr;
      bit any_error;
      bit [31:0] word_value;
      entry = '0;
      table_setup(table_id, index, '0, 1'b0, any_error);
      write(16'(map.command_address), map.read_command, slverr);
      any_error |= slverr;
      for (int word = 0; word < 4; word++) begin
        read(16'(map.data_address[word]), word_value, slverr);
        any_error |= slverr;
        entry[32*word+:32] = word_value;
      end
      ok = !any_error;
    endtask

    // Start a commit and poll until it is no longer busy. last_refused counts the writes the owners refused.
    task commit(output bit ok, input int max_polls = 1000);
      bit slverr;
      bit [31:0] status;
      ok = 1'b0;
      last_refused = 0;
      write(16'(map.commit_address), 32'h1, slverr);
      if (slverr) return;
      for (int poll = 0; poll < max_polls; poll++) begin
        read(16'(map.commit_status_address), status, slverr);
        if (slverr) return;
        if ((status & map.commit_busy_mask) == 0) begin
          last_refused = int'(status[12:8]);
          ok = (status & map.commit_error_mask) == 0;
          return;
        end
      end
      $display("ERROR host: commit still busy after %0d polls", max_polls);
    endtask

    task wait_init_done(output bit ok, input int max_polls = 1000);
      bit slverr;
      bit [31:0] status;
      ok = 1'b0;
      for (int poll = 0; poll < max_polls; poll++) begin
        read(16'(map.status_address), status, slverr);
        if (!slverr && (status & map.init_done_mask) != 0) begin
          ok = 1'b1;
          return;
        end
      end
      $display("ERROR host: init sweep not done after %0d polls", max_polls);
    endtask

    // Raw frame into the host stream
    function void send(byte unsigned data[$]);
      host_message message = new();
      message.data = data;
      sent.push_back(message);
      for (int offset = 0; offset < data.size(); offset += 4) begin
        stream_beat_t beat;
        beat.data = '0;
        beat.keep = '0;
        for (int j = 0; j < 4 && offset + j < data.size(); j++) begin
          beat.data[8*j+:8] = data[offset+j];
          beat.keep[j] = 1'b1;
        end
        beat.last = (offset + 4 >= data.size());
        beat.serial = sent.size() - 1;
        vif.in_queue.push_back(beat);
      end
    endfunction

    // Record when the block took each message
    virtual function void in_taken(stream_taken_t taken);
      if (in_index >= sent.size()) return;
      if (sent[in_index].first_ns == 0.0) sent[in_index].first_ns = taken.sim_ns;
      if (taken.last) begin
        sent[in_index].last_ns = taken.sim_ns;
        sent[in_index].last_block_ns = taken.block_ns;
        in_index++;
      end
    endfunction

    // Collect what comes out of the block
    virtual function void out_taken(stream_taken_t taken);
      if (out_open == null) begin
        out_open = new();
        out_open.first_ns = taken.sim_ns;
      end
      for (int j = 0; j < 4; j++) begin
        if (taken.keep[j] === 1'b1) out_open.data.push_back(taken.data[8*j+:8]);
      end
      if (taken.last === 1'b1) begin
        out_open.last_ns = taken.sim_ns;
        out_open.last_block_ns = taken.block_ns;
        received.push_back(out_open);
        if (received_mailbox != null) void'(received_mailbox.try_put(out_open));
        out_open = null;
      end
    endfunction
  endclass

endpackage

// Host side of the testbench
module host_harness (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] time_ns,

    output logic        apb_psel,
    output logic        apb_penable,
    output logic        apb_pwrite,
    output logic [15:0] apb_paddr,
    output logic [31:0] apb_pwdata,
    output logic [3:0]  apb_pstrb,
    output logic [2:0]  apb_pprot,
    input  logic [31:0] apb_prdata,
    input  logic        apb_pready,
    input  logic        apb_pslverr,

    output logic [31:0] host_in_tdata,
    output logic [3:0]  host_in_tkeep,
    output logic        host_in_tlast,
    output logic        host_in_tvalid,
    input  logic        host_in_tready,

    input  logic [31:0] host_out_tdata,
    input  logic [3:0]  host_out_tkeep,
    input  logic        host_out_tlast,
    input  logic        host_out_tvalid,
    output logic        host_out_tready
);
  timeunit 1ns; timeprecision 1ps;
  import host_bfm_pkg::*;

  host_if u_if (.clk(clk));
  virtual host_if vif;
  host_bfm host;

  assign u_if.rst_n = rst_n;
  assign u_if.time_ns = time_ns;

  assign apb_psel = u_if.psel;
  assign apb_penable = u_if.penable;
  assign apb_pwrite = u_if.pwrite;
  assign apb_paddr = u_if.paddr;
  assign apb_pwdata = u_if.pwdata;
  assign apb_pstrb = u_if.pstrb;
  assign apb_pprot = u_if.pprot;
  assign u_if.prdata = apb_prdata;
  assign u_if.pready = apb_pready;
  assign u_if.pslverr = apb_pslverr;

  assign host_in_tdata = u_if.in_tdata;
  assign host_in_tkeep = u_if.in_tkeep;
  assign host_in_tlast = u_if.in_tlast;
  assign host_in_tvalid = u_if.in_tvalid;
  assign u_if.in_tready = host_in_tready;

  assign u_if.out_tdata = host_out_tdata;
  assign u_if.out_tkeep = host_out_tkeep;
  assign u_if.out_tlast = host_out_tlast;
  assign u_if.out_tvalid = host_out_tvalid;
  assign host_out_tready = u_if.out_tready;

  initial vif = u_if;

  // Build the host model after time zero
  function automatic void build();
    host = new(vif);
  endfunction

endmodule
