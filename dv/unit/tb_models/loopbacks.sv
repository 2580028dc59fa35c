// Block stand-ins for the model testbench

module loop_can_block
  import can_bus_pkg::*;
#(
    parameter int NUM_CAN = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,

    input  logic [NUM_CAN-1:0]         can_rx_valid,
    output logic [NUM_CAN-1:0]         can_rx_ready,
    input  logic [NUM_CAN-1:0]         can_rx_first,
    input  logic [NUM_CAN-1:0]         can_rx_last,
    input  logic [NUM_CAN-1:0][31:0]   can_rx_data,
    input  logic [NUM_CAN-1:0][28:0]   can_rx_id,
    input  logic [NUM_CAN-1:0]         can_rx_ide,
    input  logic [NUM_CAN-1:0]         can_rx_fdf,
    input  logic [NUM_CAN-1:0]         can_rx_brs,
    input  logic [NUM_CAN-1:0]         can_rx_esi,
    input  logic [NUM_CAN-1:0][3:0]    can_rx_dlc,
    input  logic [NUM_CAN-1:0][31:0]   can_rx_timestamp,

    output logic [NUM_CAN-1:0]         can_tx_valid,
    input  logic [NUM_CAN-1:0]         can_tx_ready,
    output logic [NUM_CAN-1:0]         can_tx_first,
    output logic [NUM_CAN-1:0]         can_tx_last,
    output logic [NUM_CAN-1:0][31:0]   can_tx_data,
    output logic [NUM_CAN-1:0][28:0]   can_tx_id,
    output logic [NUM_CAN-1:0]         can_tx_ide,
    output logic [NUM_CAN-1:0]         can_tx_fdf,
    output logic [NUM_CAN-1:0]         can_tx_brs,
    output logic [NUM_CAN-1:0]         can_tx_esi,
    output logic [NUM_CAN-1:0][3:0]    can_tx_dlc,
    output logic [NUM_CAN-1:0][3:0]    can_tx_tag,
    input  logic [NUM_CAN-1:0]         can_tx_status_valid,
    input  logic [NUM_CAN-1:0][3:0]    can_tx_status_tag,
    input  logic [NUM_CAN-1:0]         can_tx_status_done,
    output logic [NUM_CAN-1:0]         can_tx_abort_request
);
  timeunit 1ns; timeprecision 1ps;

  typedef struct {
    bit [3:0] tag;
    bit       done;
    real      sim_ns;
  } status_record_t;

  int             ready_percent = 60;
  can_frame       rx_frames[NUM_CAN][$];
  can_frame       rx_open[NUM_CAN];
  can_frame       tx_queue[NUM_CAN][$];
  int             tx_beat[NUM_CAN];
  status_record_t statuses[NUM_CAN][$];
  bit             abort[NUM_CAN];
  int             ready_low_clocks[NUM_CAN];
  int             abandoned[NUM_CAN];

  function automatic int beats(can_frame frame);
    return 1 + (frame.length() + 3) / 4;
  endfunction

  for (genvar c = 0; c < NUM_CAN; c++) begin : g_channel
    initial begin
      can_rx_ready[c] = 1'b0;
      can_tx_valid[c] = 1'b0;
      can_tx_abort_request[c] = 1'b0;
      tx_beat[c] = 0;
      abort[c] = 1'b0;
      ready_low_clocks[c] = 0;
      abandoned[c] = 0;
    end

    // Take frames from the receive handover
    // A reset drops the frame in progress.
    always @(posedge clk) begin
      if (rst_n !== 1'b1) begin
        rx_open[c] = null;
      end else if (can_rx_valid[c] === 1'b1 && can_rx_ready[c] === 1'b1) begin
        if (can_rx_first[c]) begin
          rx_open[c] = new();
          rx_open[c].id = can_rx_id[c];
          rx_open[c].ide = can_rx_ide[c];
          rx_open[c].fdf = can_rx_fdf[c];
          rx_open[c].brs = can_rx_brs[c];
          rx_open[c].esi = can_rx_esi[c];
          rx_open[c].dlc = can_rx_dlc[c];
          rx_open[c].timestamp = can_rx_timestamp[c];
          rx_open[c].header_taken_ns = $realtime;
        end else if (rx_open[c] != null) begin
          for (int lane = 0; lane < 4; lane++) begin
            if (rx_open[c].data.size() < rx_open[c].length()) rx_open[c].data.push_back(can_rx_data[c][8*lane+:8]);
          end
        end
        if (can_rx_last[c] && rx_open[c] != null) begin
          rx_open[c].handover_ns = $realtime;
          rx_frames[c].push_back(rx_open[c]);
          rx_open[c] = null;
        end
      end
      can_rx_ready[c] <= (rst_n === 1'b1) && ($urandom_range(99) < ready_percent);
    end

    // Hand frames to the controller, holding each beat until it is taken
    // A reset abandons the frame in progress.
    always @(posedge clk) begin
      // Take the accepted beat
      if (rst_n !== 1'b1) begin
        if (tx_beat[c] > 0) begin
          void'(tx_queue[c].pop_front());
          tx_beat[c] = 0;
          abandoned[c]++;
        end
      end else if (can_tx_valid[c] === 1'b1 && can_tx_ready[c] === 1'b1) begin
        tx_beat[c]++;
        if (tx_beat[c] == beats(tx_queue[c][0])) begin
          void'(tx_queue[c].pop_front());
          tx_beat[c] = 0;
        end
      end

      // Count the clocks held without ready
      if (can_tx_valid[c] === 1'b1 && can_tx_ready[c] !== 1'b1) ready_low_clocks[c]++;

      // Drive the next beat
      if (rst_n !== 1'b1) begin
        can_tx_valid[c] <= 1'b0;
      end else if (!(can_tx_valid[c] === 1'b1 && can_tx_ready[c] !== 1'b1)) begin
        if (tx_queue[c].size() > 0) begin
          automatic can_frame frame = tx_queue[c][0];
          automatic int word = tx_beat[c] - 1;
          automatic bit [31:0] value = '0;
          if (word >= 0) begin
            for (int lane = 0; lane < 4; lane++) begin
              if (4 * word + lane < frame.length()) value[8*lane+:8] = frame.data[4*word+lane];
            end
          end
          can_tx_valid[c] <= 1'b1;
          can_tx_first[c] <= (tx_beat[c] == 0);
          can_tx_last[c] <= (tx_beat[c] == beats(frame) - 1);
          can_tx_data[c] <= value;
          can_tx_id[c] <= frame.id;
          can_tx_ide[c] <= frame.ide;
          can_tx_fdf[c] <= frame.fdf;
          can_tx_brs[c] <= frame.brs;
          can_tx_esi[c] <= frame.esi;
          can_tx_dlc[c] <= frame.dlc;
          can_tx_tag[c] <= frame.tag;
        end else begin
          can_tx_valid[c] <= 1'b0;
        end
      end

      // Record the transmit status
      if (can_tx_status_valid[c] === 1'b1) begin
        status_record_t status;
        status.tag = can_tx_status_tag[c];
        status.done = can_tx_status_done[c];
        status.sim_ns = $realtime;
        statuses[c].push_back(status);
      end

      can_tx_abort_request[c] <= abort[c];
    end
  end

endmodule

module loop_eth_block
  import eth_types_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int SWEEP_CLOCKS = 40
) (
    input  logic                         clk,
    input  logic                         rst_n,

    output logic [NUM_PORTS-1:0][31:0]   eth_tx_express_tdata,
    output logic [NUM_PORTS-1:0][3:0]    eth_tx_express_tkeep,
    output logic [NUM_PORTS-1:0]         eth_tx_express_tlast,
    output logic [NUM_PORTS-1:0]         eth_tx_express_tvalid,
    input  logic [NUM_PORTS-1:0]         eth_tx_express_tready,

    output logic [NUM_PORTS-1:0][31:0]   eth_tx_preempt_tdata,
    output logic [NUM_PORTS-1:0][3:0]    eth_tx_preempt_tkeep,
    output logic [NUM_PORTS-1:0]         eth_tx_preempt_tlast,
    output logic [NUM_PORTS-1:0]         eth_tx_preempt_tvalid,
    input  logic [NUM_PORTS-1:0]         eth_tx_preempt_tready,

    input  logic [NUM_PORTS-1:0][31:0]   eth_rx_express_tdata,
    input  logic [NUM_PORTS-1:0][3:0]    eth_rx_express_tkeep,
    input  logic [NUM_PORTS-1:0]         eth_rx_express_tlast,
    input  logic [NUM_PORTS-1:0]         eth_rx_express_tuser,
    input  logic [NUM_PORTS-1:0]         eth_rx_express_tvalid,
    output logic [NUM_PORTS-1:0]         eth_rx_express_tready,

    input  logic [NUM_PORTS-1:0][31:0]   eth_rx_preempt_tdata,
    input  logic [NUM_PORTS-1:0][3:0]    eth_rx_preempt_tkeep,
    input  logic [NUM_PORTS-1:0]         eth_rx_preempt_tlast,
    input  logic [NUM_PORTS-1:0]         eth_rx_preempt_tuser,
    input  logic [NUM_PORTS-1:0]         eth_rx_preempt_tvalid,
    output logic [NUM_PORTS-1:0]         eth_rx_preempt_tready,

    output logic [NUM_PORTS-1:0]         eth_hold_request
);
  timeunit 1ns; timeprecision 1ps;

  localparam int LANES = 2;

  // Lane 0 is express, lane 1 preemptable
  eth_frame    tx_queue[NUM_PORTS][LANES][$];
  int          tx_offset[NUM_PORTS][LANES];
  int          gap_percent = 0;
  bit          hold[NUM_PORTS];
  eth_frame    rx_frames[NUM_PORTS][LANES][$];
  eth_frame    rx_open[NUM_PORTS][LANES];
  int          rx_discarded[NUM_PORTS][LANES];
  bit          rx_synced[NUM_PORTS][LANES];
  int          sweep_left;

  logic [31:0] tx_tdata[NUM_PORTS][LANES];
  logic [3:0]  tx_tkeep[NUM_PORTS][LANES];
  logic        tx_tlast[NUM_PORTS][LANES];
  logic        tx_tvalid[NUM_PORTS][LANES];
  logic        tx_tready[NUM_PORTS][LANES];
  logic [31:0] rx_tdata[NUM_PORTS][LANES];
  logic [3:0]  rx_tkeep[NUM_PORTS][LANES];
  logic        rx_tlast[NUM_PORTS][LANES];
  logic        rx_tuser[NUM_PORTS][LANES];
  logic        rx_tvalid[NUM_PORTS][LANES];
  logic        rx_tready;

  // Hold receive ready low in reset and a short sweep
  always @(posedge clk) begin
    if (rst_n !== 1'b1) sweep_left <= SWEEP_CLOCKS;
    else if (sweep_left > 0) sweep_left <= sweep_left - 1;
  end
  assign rx_tready = (rst_n === 1'b1) && (sweep_left == 0);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign eth_tx_express_tdata[p] = tx_tdata[p][0];
    assign eth_tx_express_tkeep[p] = tx_tkeep[p][0];
    assign eth_tx_express_tlast[p] = tx_tlast[p][0];
    assign eth_tx_express_tvalid[p] = tx_tvalid[p][0];
    assign tx_tready[p][0] = eth_tx_express_tready[p];
    assign eth_tx_preempt_tdata[p] = tx_tdata[p][1];
    assign eth_tx_preempt_tkeep[p] = tx_tkeep[p][1];
    assign eth_tx_preempt_tlast[p] = tx_tlast[p][1];
    assign eth_tx_preempt_tvalid[p] = tx_tvalid[p][1];
    assign tx_tready[p][1] = eth_tx_preempt_tready[p];

    assign rx_tdata[p][0] = eth_rx_express_tdata[p];
    assign rx_tkeep[p][0] = eth_rx_express_tkeep[p];
    assign rx_tlast[p][0] = eth_rx_express_tlast[p];
    assign rx_tuser[p][0] = eth_rx_express_tuser[p];
    assign rx_tvalid[p][0] = eth_rx_express_tvalid[p];
    assign eth_rx_express_tready[p] = rx_tready;
    assign rx_tdata[p][1] = eth_rx_preempt_tdata[p];
    assign rx_tkeep[p][1] = eth_rx_preempt_tkeep[p];
    assign rx_tlast[p][1] = eth_rx_preempt_tlast[p];
    assign rx_tuser[p][1] = eth_rx_preempt_tuser[p];
    assign rx_tvalid[p][1] = eth_rx_preempt_tvalid[p];
    assign eth_rx_preempt_tready[p] = rx_tready;

    initial begin
      hold[p] = 1'b0;
      eth_hold_request[p] = 1'b0;
    end

    always @(posedge clk) eth_hold_request[p] <= hold[p] && (rst_n === 1'b1);

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      initial begin
        tx_tvalid[p][lane] = 1'b0;
        tx_offset[p][lane] = 0;
        rx_discarded[p][lane] = 0;
        rx_synced[p][lane] = 1'b0;
      end

      // Send queued frames, without gaps inside a frame
      always @(posedge clk) begin
        bit moved;

        // Retire the beat taken
        moved = (tx_tvalid[p][lane] === 1'b1) && (tx_tready[p][lane] === 1'b1);
        if (moved) begin
          tx_offset[p][lane] += 4;
          if (tx_offset[p][lane] >= tx_queue[p][lane][0].data.size()) begin
            void'(tx_queue[p][lane].pop_front());
            tx_offset[p][lane] = 0;
          end
        end

        // Drive the next beat, with a random gap before a frame
        if (moved || tx_tvalid[p][lane] !== 1'b1) begin
          if (tx_queue[p][lane].size() > 0 && rst_n === 1'b1
              && (tx_offset[p][lane] > 0 || $urandom_range(99) >= gap_percent)) begin
            automatic eth_frame frame = tx_queue[p][lane][0];
            automatic int offset = tx_offset[p][lane];
            automatic logic [31:0] data = '0;
            automatic logic [3:0] keep = '0;
            for (int j = 0; j < 4 && offset + j < frame.data.size(); j++) begin
              data[8*j+:8] = frame.data[offset+j];
              keep[j] = 1'b1;
            end
            tx_tvalid[p][lane] <= 1'b1;
            tx_tdata[p][lane] <= data;
            tx_tkeep[p][lane] <= keep;
            tx_tlast[p][lane] <= (offset + 4 >= frame.data.size());
          end else begin
            tx_tvalid[p][lane] <= 1'b0;
          end
        end
      end

      // Receive frames, dropping everything up to the first end of frame after reset
      always @(posedge clk) begin
        if (rst_n !== 1'b1) begin
          rx_synced[p][lane] = 1'b0;
          rx_open[p][lane] = null;
        end else if (rx_tvalid[p][lane] === 1'b1 && rx_tready === 1'b1) begin
          if (!rx_synced[p][lane]) begin
            if (rx_tlast[p][lane] === 1'b1) begin
              rx_synced[p][lane] = 1'b1;
              rx_discarded[p][lane]++;
            end
          end else begin
            // Collect the bytes of a frame
            if (rx_open[p][lane] == null) begin
              rx_open[p][lane] = new();
              rx_open[p][lane].rx_first_ns = $realtime;
            end
            for (int j = 0; j < 4; j++) begin
              if (rx_tkeep[p][lane][j] === 1'b1) rx_open[p][lane].data.push_back(rx_tdata[p][lane][8*j+:8]);
            end
            if (rx_tlast[p][lane] === 1'b1) begin
              rx_open[p][lane].bad = (rx_tuser[p][lane] === 1'b1);
              rx_open[p][lane].rx_last_ns = $realtime;
              rx_frames[p][lane].push_back(rx_open[p][lane]);
              rx_open[p][lane] = null;
            end
          end
        end
      end
    end
  end

endmodule

module loop_host_block #(
    parameter int SWEEP_CLOCKS = 60
) (
    input  logic        clk,
    input  logic        rst_n,

    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [15:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [3:0]  apb_pstrb,
    input  logic [2:0]  apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    input  logic [31:0] host_in_tdata,
    input  logic [3:0]  host_in_tkeep,
    input  logic        host_in_tlast,
    input  logic        host_in_tvalid,
    output logic        host_in_tready,

    output logic [31:0] host_out_tdata,
    output logic [3:0]  host_out_tkeep,
    output logic        host_out_tlast,
    output logic        host_out_tvalid,
    input  logic        host_out_tready
);
  timeunit 1ns; timeprecision 1ps;

  // Stand-in map with the table registers, an ID word and 16 plain registers in window 1
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] STATUS = 16'h0008;
  localparam logic [15:0] SELECT = 16'h0040;
  localparam logic [15:0] INDEX = 16'h0044;
  localparam logic [15:0] DATA0 = 16'h0048;
  localparam logic [15:0] COMMAND = 16'h0058;
  localparam logic [15:0] COMMIT = 16'h0060;
  localparam logic [15:0] COMMIT_STATUS = 16'h0064;
  localparam logic [15:0] PLAIN = 16'h1000;
  localparam int COMMAND_READ = 1;
  localparam int COMMAND_STAGE = 2;
  localparam int TABLE_ENTRIES = 16;

  logic [31:0]  registers[16];
  logic [127:0] table_entries[16];
  logic [127:0] staged_entry[$];
  int           staged_index[$];
  logic [31:0]  table_select;
  logic [31:0]  table_index;
  logic [31:0]  table_data[4];
  int           busy_left;
  int           refused;
  int           sweep_left;
  int           wait_left;
  bit           in_access;
  real          sweep_end_ns;
  int           max_wait = 3;
  int           in_ready_percent = 70;
  byte unsigned in_frames[$][$];
  byte unsigned in_open[$];
  byte unsigned out_queue[$][$];
  int           out_offset;
  int           out_gap_percent = 30;

  initial begin
    apb_pready = 1'b0;
    apb_pslverr = 1'b0;
    apb_prdata = '0;
    host_in_tready = 1'b0;
    host_out_tvalid = 1'b0;
    in_access = 1'b0;
    out_offset = 0;
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      sweep_left <= SWEEP_CLOCKS;
      busy_left <= 0;
    end else if (sweep_left > 0) begin
      sweep_left <= sweep_left - 1;
      if (sweep_left == 1) sweep_end_ns <= $realtime;
    end else if (busy_left > 0) begin
      busy_left <= busy_left - 1;
    end
  end

  // Answer one register access
  function automatic bit access(bit write, logic [15:0] address, logic [31:0] wdata, output logic [31:0] rdata);
    rdata = '0;
    if (address >= PLAIN && address < PLAIN + 16'h40) begin
      if (write) registers[address[5:2]] = wdata;
      rdata = registers[address[5:2]];
      return 1'b0;
    end
    case (address)
      ID: begin
        rdata = 32'h4B47_5700;
        return write;
      end
      STATUS: begin
        rdata = {30'b0, busy_left > 0, sweep_left == 0};
        return write;
      end
      SELECT: begin
        if (write) table_select = wdata;
        rdata = table_select;
        return 1'b0;
      end
      INDEX: begin
        if (write) table_index = wdata;
        rdata = table_index;
        return 1'b0;
      end
      DATA0, DATA0 + 4, DATA0 + 8, DATA0 + 12: begin
        if (write) table_data[(address-DATA0)>>2] = wdata;
        rdata = table_data[(address-DATA0)>>2];
        return 1'b0;
      end
      COMMAND: begin
        if (!write) return 1'b0;
        if (wdata == COMMAND_READ && table_index < TABLE_ENTRIES) begin
          {table_data[3], table_data[2], table_data[1], table_data[0]} = table_entries[table_index];
          return 1'b0;
        end
        if (wdata == COMMAND_STAGE && staged_entry.size() < 16) begin
          staged_entry.push_back({table_data[3], table_data[2], table_data[1], table_data[0]});
          staged_index.push_back(int'(table_index));
          return 1'b0;
        end
        return 1'b1;
      end
      COMMIT: begin
        if (!write || busy_left > 0) return 1'b1;
        refused = 0;
        foreach (staged_entry[i]) begin
          if (staged_index[i] < TABLE_ENTRIES) table_entries[staged_index[i]] = staged_entry[i];
          else refused++;
        end
        staged_entry.delete();
        staged_index.delete();
        busy_left = 5;
        return 1'b0;
      end
      COMMIT_STATUS: begin
        rdata = {19'b0, 5'(refused), 5'b0, refused > 0, busy_left == 0, busy_left > 0};
        return write;
      end
      default: return 1'b1;
    endcase
  endfunction

  // APB slave with random wait states, pready low through reset and the sweep
  always @(posedge clk) begin
    logic [31:0] rdata;
    if (rst_n !== 1'b1 || sweep_left > 0) begin
      apb_pready <= 1'b0;
      in_access = 1'b0;
    end else if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1) begin
      apb_pready <= 1'b0;
      in_access = 1'b0;
    end else if (apb_psel === 1'b1) begin
      if (!in_access) begin
        in_access = 1'b1;
        wait_left = (apb_penable === 1'b1) ? 0 : $urandom_range(max_wait, 0);
      end else if (wait_left > 0) begin
        wait_left--;
      end
      if (wait_left == 0) begin
        apb_pslverr <= access(apb_pwrite, apb_paddr, apb_pwdata, rdata);
        apb_prdata <= rdata;
        apb_pready <= 1'b1;
      end
    end
  end

  // Host stream into the block
  always @(posedge clk) begin
    if (host_in_tvalid === 1'b1 && host_in_tready === 1'b1) begin
      for (int j = 0; j < 4; j++) begin
        if (host_in_tkeep[j]) in_open.push_back(host_in_tdata[8*j+:8]);
      end
      if (host_in_tlast) begin
        in_frames.push_back(in_open);
        in_open.delete();
      end
    end
    host_in_tready <= (rst_n === 1'b1) && ($urandom_range(99) < in_ready_percent);
  end

  // Host stream out of the block
  always @(posedge clk) begin
    bit moved;
    moved = (host_out_tvalid === 1'b1) && (host_out_tready === 1'b1);
    if (moved) begin
      out_offset += 4;
      if (out_offset >= out_queue[0].size()) begin
        void'(out_queue.pop_front());
        out_offset = 0;
      end
    end
    if (moved || host_out_tvalid !== 1'b1) begin
      if (out_queue.size() > 0 && rst_n === 1'b1 && $urandom_range(99) >= out_gap_percent) begin
        automatic logic [31:0] data = '0;
        automatic logic [3:0] keep = '0;
        for (int j = 0; j < 4 && out_offset + j < out_queue[0].size(); j++) begin
          data[8*j+:8] = out_queue[0][out_offset+j];
          keep[j] = 1'b1;
        end
        host_out_tvalid <= 1'b1;
        host_out_tdata <= data;
        host_out_tkeep <= keep;
        host_out_tlast <= (out_offset + 4 >= out_queue[0].size());
      end else begin
        host_out_tvalid <= 1'b0;
      end
    end
  end

endmodule
