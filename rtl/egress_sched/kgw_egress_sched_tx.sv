// Egress transmit engine

module kgw_egress_sched_tx
  import kgw_pkg::*;
  import kgw_egress_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic start,
  input frame_desc_t start_desc,
  input logic [7:0] start_cells,
  input logic [CELL_BITS-1:0] start_cell,
  input cell_t start_next,
  input logic start_read_granted,
  output logic busy,

  output logic link_valid,
  output cell_t link_handle,
  input logic link_grant,
  input logic link_resp_valid,
  input cell_t link_resp_next,

  output logic read_valid,
  output cell_t read_handle,
  input logic read_grant,
  input logic cell_valid,
  input cell_t cell_handle,
  input logic [CELL_BITS-1:0] cell_data,

  output logic free_valid,
  output cell_t free_handle,
  input logic free_grant,

  output logic [31:0] tdata,
  output logic [3:0] tkeep,
  output logic tlast,
  output logic tvalid,
  input logic tready,

  output logic timestamp_taken,
  output logic [7:0] timestamp_tag
);

  localparam int unsigned BUFFERED_CELLS = 2;
  localparam int unsigned WORDS_W = FRAME_LEN_W - 1;

  typedef struct packed {
    cell_t handle;
    logic [CELL_BITS-1:0] data;
  } held_cell_t;

  logic [CELL_BITS-1:0] current_cell;
  cell_t current_handle;
  logic current_valid;
  logic [2:0] word_index;
  logic [WORDS_W-1:0] words_sent;
  logic [WORDS_W-1:0] last_word;
  logic [3:0] last_keep;
  logic timestamp_request;
  logic [7:0] tag;

  logic fetch_valid;
  cell_t fetch_handle;
  logic [7:0] fetch_left;
  logic fetch_read_done;
  logic fetch_link_done;
  logic fetch_link_requested;
  cell_t fetch_following;
  logic [1:0] reads_in_flight;

  logic held_in_ready;
  logic held_out_valid;
  logic held_take;
  held_cell_t held_out;
  logic [1:0] held_count;

  logic free_in_ready;
  logic [2:0] unused_free_count;
  logic unused_fields;
  logic free_push;

  logic sending;
  logic [CELL_BITS-1:0] send_cell;
  cell_t send_handle;
  logic send_valid;
  logic [2:0] send_index;
  logic [WORDS_W-1:0] send_count;
  logic [WORDS_W-1:0] send_last;
  logic [3:0] send_keep;
  logic send_timestamp;
  logic [7:0] send_tag;
  logic [3:0] start_keep;

  logic beat;
  logic frame_end;
  logic cell_end;
  logic room;

  // Cells read ahead of the one being sent
  kgw_fifo #(
    .WIDTH($bits(held_cell_t)),
    .DEPTH(BUFFERED_CELLS)
  ) u_held (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(cell_valid),
    .in_ready(held_in_ready),
    .in_data({cell_handle, cell_data}),
    .out_valid(held_out_valid),
    .out_ready(held_take),
    .out_data(held_out),
    .count(held_count)
  );

  // Cells sent and waiting to be freed
  kgw_fifo #(
    .WIDTH(CELL_W),
    .DEPTH(4)
  ) u_frees (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(free_push),
    .in_ready(free_in_ready),
    .in_data(send_handle),
    .out_valid(free_valid),
    .out_ready(free_grant),
    .out_data(free_handle),
    .count(unused_free_count)
  );

  // Keep of the last beat of the starting frame
  always_comb begin
    unique case (start_desc.length[1:0])
      2'd1: start_keep = 4'b0001;
      2'd2: start_keep = 4'b0011;
      2'd3: start_keep = 4'b0111;
      default: start_keep = 4'b1111;
    endcase
  end

  // Offer the first word in the start clock straight from the start inputs, and later words
  // from the registered state
  always_comb begin
    if (start) begin
      sending = 1'b1;
      send_cell = start_cell;
      send_handle = start_desc.head;
      send_valid = 1'b1;
      send_index = '0;
      send_count = '0;
      send_last = WORDS_W'((start_desc.length - 1'b1) >> 2);
      send_keep = start_keep;
      send_timestamp = start_desc.timestamp_request;
      send_tag = start_desc.timestamp_tag;
    end else begin
      sending = busy;
      send_cell = current_cell;
      send_handle = current_handle;
      send_valid = current_valid;
      send_index = word_index;
      send_count = words_sent;
      send_last = last_word;
      send_keep = last_keep;
      send_timestamp = timestamp_request;
      send_tag = tag;
    end
  end

  // Stream the current cell, four bytes a beat
  assign tvalid = sending && send_valid && free_in_ready;
  assign tdata = send_cell[32*send_index+:32];
  assign tlast = sending && send_count == send_last;
  assign tkeep = tlast ? send_keep : 4'hF;
  assign beat = tvalid && tready;
  assign frame_end = beat && tlast;
  assign cell_end = beat && !tlast && send_index == 3'd7;
  assign free_push = frame_end || cell_end;
  assign held_take = sending && held_out_valid && (!send_valid || cell_end);

  // Report the first word of a tagged frame
  assign timestamp_taken = beat && send_count == '0 && send_timestamp;
  assign timestamp_tag = send_tag;

  // Frame being sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      current_valid <= 1'b0;
    end else begin
      busy <= sending;
      current_valid <= send_valid;
      if (frame_end) begin
        busy <= 1'b0;
        current_valid <= 1'b0;
      end else if (held_take) begin
        current_valid <= 1'b1;
      end else if (cell_end) begin
        current_valid <= 1'b0;
      end
    end
  end

  // Word position and the current cell
  always_ff @(posedge clk) begin
    current_cell <= send_cell;
    current_handle <= send_handle;
    word_index <= send_index;
    words_sent <= send_count;
    last_word <= send_last;
    last_keep <= send_keep;
    timestamp_request <= send_timestamp;
    tag <= send_tag;
    if (beat) begin
      words_sent <= send_count + 1'b1;
      word_index <= send_index + 1'b1;
    end
    if (held_take) begin
      current_cell <= held_out.data;
      current_handle <= held_out.handle;
    end
  end

  // Read ahead one cell and its successor handle at a time, within the buffered room
  assign room = held_in_ready && 2'(held_count) + reads_in_flight < 2'(BUFFERED_CELLS);
  assign read_valid = fetch_valid && !fetch_read_done && room;
  assign read_handle = fetch_handle;
  assign link_valid = fetch_valid && fetch_left > 8'd1 && !fetch_link_requested;
  assign link_handle = fetch_handle;

  // Fetch state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      fetch_read_done <= 1'b0;
      fetch_link_done <= 1'b0;
      fetch_link_requested <= 1'b0;
      reads_in_flight <= '0;
    end else begin
      reads_in_flight <= reads_in_flight + 2'((read_valid || start) && read_grant) - 2'(cell_valid);
      if (start) begin
        fetch_valid <= start_cells > 8'd1;
        fetch_read_done <= start_read_granted;
        fetch_link_done <= 1'b0;
        fetch_link_requested <= 1'b0;
      end else if (fetch_valid) begin
        if ((fetch_read_done || (read_valid && read_grant)) && (fetch_link_done || link_resp_valid || fetch_left == 8'd1)) begin
          fetch_valid <= fetch_left > 8'd1;
          fetch_read_done <= 1'b0;
          fetch_link_done <= 1'b0;
          fetch_link_requested <= 1'b0;
        end else begin
          if (link_valid && link_grant) begin
            fetch_link_requested <= 1'b1;
          end
          if (read_valid && read_grant) begin
            fetch_read_done <= 1'b1;
          end
          if (link_resp_valid) begin
            fetch_link_done <= 1'b1;
          end
        end
      end
    end
  end

  // Step to the next cell once its read and link are done
  always_ff @(posedge clk) begin
    if (start) begin
      fetch_handle <= start_next;
      fetch_left <= start_cells - 8'd1;
    end else if (fetch_valid) begin
      if (link_resp_valid) begin
        fetch_following <= link_resp_next;
      end
      if ((fetch_read_done || (read_valid && read_grant)) && (fetch_link_done || link_resp_valid || fetch_left == 8'd1)) begin
        fetch_handle <= fetch_link_done ? fetch_following : link_resp_next;
        fetch_left <= fetch_left - 8'd1;
      end
    end
  end

  // Unused fields
  assign unused_fields = ^{start_desc.container_time, start_desc.from_host, start_desc.stream, start_desc.best_effort};

endmodule
