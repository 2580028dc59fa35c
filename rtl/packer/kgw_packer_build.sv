// Container builder

module kgw_packer_build
  import kgw_pkg::*;
  import kgw_packer_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,

  // From selection
  input  logic                      container_start,
  input  container_info_t           container_info,
  input  logic                      take_valid,
  output logic                      take_ready,
  input  record_ref_t               take_record,
  input  logic                      selection_done,
  input  logic [RECORD_COUNT_W-1:0] selected_count,
  input  logic [RECORD_BYTES_W-1:0] selected_bytes,
  output logic                      build_done,
  output logic                      busy,
  input  logic                      writes_queued,

  input  logic [47:0]               source_mac [NUM_PORTS],

  // Sequence number
  output logic                      frer_req_valid,
  input  logic                      frer_req_ready,
  output stream_t                   frer_req_stream,
  input  logic                      frer_resp_valid,
  input  logic [SEQ_W-1:0]          frer_resp_sequence,

  // Buffer manager
  output logic                      alloc_valid,
  input  logic                      alloc_ready,
  output account_t                  alloc_account,
  input  logic                      alloc_resp_valid,
  input  logic                      alloc_resp_ok,
  input  cell_t                     alloc_resp_handle,
  output logic                      write_valid,
  input  logic                      write_ready,
  output cell_t                     write_handle,
  output logic [CELL_BITS-1:0]      write_data,
  output logic                      read_valid,
  input  logic                      read_ready,
  output cell_t                     read_handle,
  input  logic                      read_resp_valid,
  input  logic [CELL_BITS-1:0]      read_resp_data,

  // Copied record cells to free
  output logic                      free_valid,
  input  logic                      free_ready,
  output cell_t                     free_handle,

  // Handle lists and finished copies for the sender
  output logic [NUM_PORTS-1:0]      list_push,
  output cell_t                     list_handle,
  output logic                      packet_valid,
  input  logic                      packet_ready,
  output packet_entry_t             packet_data,

  // Container counters
  output logic                      stat_valid,
  input  logic                      stat_ready,
  output stat_event_t               stat_event
);

  localparam int unsigned READ_CREDITS = 4;
  localparam int unsigned READ_CREDIT_W = $clog2(READ_CREDITS + 1);

  stream_state_e state;
  container_info_t info;
  logic [SEQ_W-1:0] sequence_number;
  logic             sequence_valid;
  logic             frer_pending;
  logic             selected;
  logic [RECORD_COUNT_W-1:0] final_count;
  logic [RECORD_BYTES_W-1:0] final_bytes;

  // Copies and cell writer
  logic [NUM_PORTS-1:0]    active;
  logic [NUM_PORTS-1:0]    failed;
  logic [CELL_INDEX_W-1:0] granted [NUM_PORTS];
  logic [NUM_PORTS-1:0]    handle_valid;
  logic                    write_hold;
  logic                    staging_busy;
  logic                    all_written;

  // Record reads
  logic                    list_valid;
  logic                    list_pop;
  record_ref_t             list_record;
  logic [1:0]              read_cell;
  logic [1:0]              record_cell_count;
  logic [READ_CREDIT_W-1:0] read_credit;
  logic                    read_fire;
  logic                    info_in_ready;
  logic                    info_valid;
  // Record lengths are whole words
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RECORD_LEN_W-1:0] info_length;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    info_pop;
  logic                    data_valid;
  logic [CELL_BITS-1:0]    data_cell;
  logic                    data_pop;
  logic                    release_in_ready;
  logic                    release_valid;
  logic [3:0]              reads_done;

  // Word stream
  logic [FRAME_WORD_W-1:0] word_index;
  logic [4:0]              record_word;
  logic [4:0]              record_last_word;
  logic                    emit;
  logic [31:0]             emit_word;
  logic                    cell_end;
  logic                    records_drained;
  logic                    cell_ready;
  logic                    cell0_copy;
  logic                    packet_copy;
  logic [3:0]              stats_pending;
  logic [FRAME_LEN_W-1:0]  frame_length;

  assign busy = (state != ST_IDLE);
  assign active = info.port_mask;

  // Request one sequence number per container
  assign frer_req_valid = frer_pending;
  assign frer_req_stream = info.stream;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frer_pending <= 1'b0;
      sequence_valid <= 1'b0;
    end else begin
      if (container_start) begin
        frer_pending <= 1'b1;
        sequence_valid <= 1'b0;
      end else if (frer_req_ready) begin
        frer_pending <= 1'b0;
      end
      if (frer_resp_valid) begin
        sequence_valid <= 1'b1;
      end
    end
  end

  // Hold the container fields
  always_ff @(posedge clk) begin
    if (container_start) begin
      info <= container_info;
    end
    if (frer_resp_valid) begin
      sequence_number <= frer_resp_sequence;
    end
    if (selection_done) begin
      final_count <= selected_count;
      final_bytes <= selected_bytes;
    end
  end

  // Allocate, stage and write the cells of each copy
  kgw_packer_write u_write (
    .clk(clk),
    .rst_n(rst_n),
    .container_start(container_start),
    .busy(busy),
    .state(state),
    .cell0_copy(cell0_copy),
    .info(info),
    .sequence_number(sequence_number),
    .final_count(final_count),
    .final_bytes(final_bytes),
    .source_mac(source_mac),
    .emit(emit),
    .emit_word(emit_word),
    .cell_word(word_index[CELL_WORD_W-1:0]),
    .cell_end(cell_end),
    .failed(failed),
    .granted(granted),
    .write_hold(write_hold),
    .staging_busy(staging_busy),
    .all_written(all_written),
    .handle_valid(handle_valid),
    .alloc_valid(alloc_valid),
    .alloc_ready(alloc_ready),
    .alloc_account(alloc_account),
    .alloc_resp_valid(alloc_resp_valid),
    .alloc_resp_ok(alloc_resp_ok),
    .alloc_resp_handle(alloc_resp_handle),
    .write_valid(write_valid),
    .write_ready(write_ready),
    .write_handle(write_handle),
    .write_data(write_data),
    .list_push(list_push),
    .list_handle(list_handle)
  );

  // Queue the selected records for their reads
  kgw_fifo #(
    .WIDTH($bits(record_ref_t)),
    .DEPTH(8)
  ) u_list (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(take_valid),
    .in_ready(take_ready),
    .in_data(take_record),
    .out_valid(list_valid),
    .out_ready(list_pop),
    .out_data(list_record),
    // Fill level not used
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Read each cell of the record, keeping at most four cells in flight or buffered
  assign record_cell_count = record_cells(list_record.length);
  assign read_valid = list_valid && read_credit != '0 && release_in_ready
                      && (read_cell != '0 || info_in_ready);
  assign read_fire = read_valid && read_ready;
  assign list_pop = read_fire && (read_cell == record_cell_count - 1'b1);

  always_comb begin
    unique case (read_cell)
      2'd0: read_handle = list_record.handle;
      2'd1: read_handle = list_record.cell1;
      default: read_handle = list_record.cell2;
    endcase
  end

  // Count cells, credits and returned reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_cell <= '0;
      read_credit <= READ_CREDIT_W'(READ_CREDITS);
      reads_done <= '0;
    end else begin
      if (read_fire) begin
        read_cell <= list_pop ? 2'd0 : read_cell + 1'b1;
      end
      if (read_fire && !data_pop) begin
        read_credit <= read_credit - 1'b1;
      end else if (!read_fire && data_pop) begin
        read_credit <= read_credit + 1'b1;
      end
      if (read_resp_valid && !(free_valid && free_ready)) begin
        reads_done <= reads_done + 1'b1;
      end else if (!read_resp_valid && (free_valid && free_ready)) begin
        reads_done <= reads_done - 1'b1;
      end
    end
  end

  // Record lengths in read order
  kgw_fifo #(
    .WIDTH(RECORD_LEN_W),
    .DEPTH(4)
  ) u_record_info (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(read_fire && read_cell == '0),
    .in_ready(info_in_ready),
    .in_data(list_record.length),
    .out_valid(info_valid),
    .out_ready(info_pop),
    .out_data(info_length),
    // Fill level not used
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  kgw_fifo #(
    .WIDTH(CELL_W),
    .DEPTH(8)
  ) u_release (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(read_fire),
    .in_ready(release_in_ready),
    .in_data(read_handle),
    .out_valid(release_valid),
    .out_ready(free_valid && free_ready),
    .out_data(free_handle),
    // Fill level not used
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Free a copied cell once its read has returned
  assign free_valid = release_valid && reads_done != '0;

  // Returned cell data
  kgw_fifo #(
    .WIDTH(CELL_BITS),
    .DEPTH(READ_CREDITS)
  ) u_cell_data (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(read_resp_valid),
    // The bound checker asserts room at each push
    /* verilator lint_off PINCONNECTEMPTY */
    .in_ready(),
    /* verilator lint_on PINCONNECTEMPTY */
    .in_data(read_resp_data),
    .out_valid(data_valid),
    .out_ready(data_pop),
    .out_data(data_cell),
    // Fill level not used
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Stream words from the container time to the last record or padding word
  assign cell_end = (word_index[2:0] == 3'd7);
  assign cell_ready = !(cell_end && staging_busy);
  assign record_last_word = 5'(info_length[RECORD_LEN_W-1:2]) - 1'b1;
  assign records_drained = selected && !take_valid && !list_valid && !info_valid
                           && read_cell == '0;

  always_comb begin
    emit = 1'b0;
    emit_word = '0;
    info_pop = 1'b0;
    data_pop = 1'b0;
    unique case (state)
      ST_TIME_HIGH: begin
        emit = cell_ready;
        emit_word = swap32(info.container_time[63:32]);
      end
      ST_TIME_LOW: begin
        emit = cell_ready;
        emit_word = swap32(info.container_time[31:0]);
      end
      ST_RECORDS: begin
        emit = cell_ready && info_valid && data_valid;
        emit_word = data_cell[32*record_word[2:0]+:32];
        info_pop = emit && (record_word == record_last_word);
        data_pop = emit && (record_word[2:0] == 3'd7 || record_word == record_last_word);
      end
      ST_PAD: begin
        emit = cell_ready;
      end
      default: begin
      end
    endcase
  end

  // Track the end of selection
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selected <= 1'b0;
    end else if (container_start) begin
      selected <= 1'b0;
    end else if (selection_done) begin
      selected <= 1'b1;
    end
  end

  // Step through the container
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      word_index <= '0;
      record_word <= '0;
      cell0_copy <= 1'b0;
      packet_copy <= 1'b0;
      stats_pending <= '0;
    end else begin
      if (emit) begin
        word_index <= word_index + 1'b1;
      end
      if (info_pop) begin
        record_word <= '0;
      end else if (state == ST_RECORDS && emit) begin
        record_word <= record_word + 1'b1;
      end

      unique case (state)
        ST_IDLE: begin
          if (container_start) begin
            word_index <= FRAME_WORD_W'(CONTAINER_TIME_WORD);
            record_word <= '0;
            state <= ST_TIME_HIGH;
          end
        end

        ST_TIME_HIGH: begin
          if (emit) begin
            state <= ST_TIME_LOW;
          end
        end

        ST_TIME_LOW: begin
          if (emit) begin
            state <= ST_RECORDS;
          end
        end

        ST_RECORDS: begin
          if (records_drained) begin
            state <= (word_index < FRAME_WORD_W'(MIN_FRAME_WORDS)) ? ST_PAD : ST_FLUSH;
          end
        end

        ST_PAD: begin
          if (emit && word_index == FRAME_WORD_W'(MIN_FRAME_WORDS - 1)) begin
            state <= ST_FLUSH;
          end
        end

        ST_FLUSH: begin
          if (word_index[2:0] == 3'd0 || !staging_busy) begin
            state <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (all_written && sequence_valid) begin
            cell0_copy <= 1'b0;
            state <= ST_CELL0;
          end
        end

        ST_CELL0: begin
          if (!active[cell0_copy] || (failed[cell0_copy] && !write_hold)
              || write_ready) begin
            cell0_copy <= 1'b1;
            if (cell0_copy) begin
              packet_copy <= 1'b0;
              state <= ST_PACKETS;
            end
          end
        end

        ST_PACKETS: begin
          if (!writes_queued && (!active[packet_copy] || packet_ready)) begin
            packet_copy <= 1'b1;
            if (packet_copy) begin
              stats_pending <= {failed[1], failed[0], final_count == '0, 1'b1};
              state <= ST_STATS;
            end
          end
        end

        ST_STATS: begin
          if (stats_pending == '0) begin
            state <= ST_DRAIN;
          end else if (stat_ready) begin
            for (int index = 0; index < 4; index++) begin
              if (stats_pending[index]
                  && (stats_pending & ((4'd1 << index) - 1'b1)) == '0) begin
                stats_pending[index] <= 1'b0;
              end
            end
          end
        end

        ST_DRAIN: begin
          if (handle_valid == '0) begin
            state <= ST_DONE;
          end
        end

        ST_DONE: begin
          state <= ST_IDLE;
        end

        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  assign build_done = (state == ST_DONE);

  // Hand finished copies to the sender
  // A copy waits until every write has left the buffer queue, so that the egress can neither read
  // nor free a cell before its write reaches the buffer manager.
  assign frame_length = FRAME_LEN_W'({word_index, 2'b00});
  assign packet_valid = (state == ST_PACKETS) && active[packet_copy] && !writes_queued;

  always_comb begin
    packet_data.port = packet_copy;
    packet_data.abandoned = failed[packet_copy];
    packet_data.cells = granted[packet_copy];
    packet_data.desc = '0;
    packet_data.desc.tc = info.tc;
    packet_data.desc.stream = info.stream;
    packet_data.desc.length = frame_length;
    packet_data.desc.container_time = info.container_time[TIME_W-1:0];
    packet_data.desc.restart_count = info.restart_count[packet_copy];
  end

  // Count the container on its stream
  always_comb begin
    stat_valid = (state == ST_STATS) && (stats_pending != '0);
    stat_event.set = STAT_SET_STREAM;
    stat_event.index = info.stream;
    stat_event.counter = STAT_CONTAINERS;
    if (stats_pending[0]) begin
      stat_event.counter = STAT_CONTAINERS;
    end else if (stats_pending[1]) begin
      stat_event.counter = STAT_EMPTY_CONTAINERS;
    end else begin
      stat_event.counter = STAT_COUNTER_W'(DROP_NO_BUFFER);
    end
  end

endmodule
