// Ethernet receive context

module kgw_eth_ingress_rx
  import kgw_pkg::*;
  import kgw_eth_ingress_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     operational,
  input  time_t                    linear_time,
  input  logic [SECONDS_W-1:0]     ptp_seconds,
  input  logic [NANOS_W-1:0]       ptp_nanos,
  input  logic [NUM_TC-1:0]        gate_state,

  // MAC client stream
  input  logic [31:0]              rx_tdata,
  input  logic [3:0]               rx_tkeep,
  input  logic                     rx_tlast,
  input  logic                     rx_tuser,
  input  logic                     rx_tvalid,
  output logic                     rx_tready,
  output logic                     synced,

  // Stream identification
  output logic                     lookup_valid,
  input  logic                     lookup_ready,
  output logic [63:0]              lookup_key,
  input  logic                     lookup_resp_valid,
  input  lookup_t                  lookup_resp,

  // Cell requests, merged by the port
  output logic                     alloc_valid,
  input  logic                     alloc_ready,
  output account_t                 alloc_account,
  input  logic                     alloc_resp_valid,
  input  logic                     alloc_resp_ok,
  input  cell_t                    alloc_resp_handle,
  output logic                     write_valid,
  input  logic                     write_ready,
  output cell_t                    write_handle,
  output logic [CELL_BITS-1:0]     write_data,
  input  logic                     writes_queued,

  // Handles of stored frames, read by the drain
  input  logic                     handle_read,
  input  logic [HANDLE_ADDR_W-1:0] handle_address,
  output cell_t                    handle_data,
  input  logic                     slot_release,

  // Frame end toward the verdict
  output logic                     frame_valid,
  input  logic                     frame_ready,
  output frame_end_t               frame
);

  typedef struct packed {
    logic                    busy;
    logic                    ended;
    logic                    parsed;
    logic                    looked_up;
    logic                    storing;
    logic [STAGE_W:0]        in_stage;
    logic [CELL_INDEX_W-1:0] granted;
    account_t                account;
    frame_end_t              record;
  } frame_info_t;

  typedef struct packed {
    logic             tag;
    logic             skipped;
    logic             answered;
    logic             ok;
    cell_t            handle;
  } stage_entry_t;

  frame_info_t info[2];
  logic receive_tag;
  logic retire_tag;
  logic lookup_tag;
  logic lookup_outstanding;
  logic lookup_accept;
  logic lookup_tag_next;
  logic [47:0] lookup_destination_q;
  logic [11:0] lookup_vid_q;
  logic key_loaded;
  logic parse_start;
  logic start_tag;
  logic current_tracked;
  logic tracked_now;
  logic current_tag;
  logic [7:0] overruns;

  logic beat;
  logic first_beat;
  logic [BEAT_W-1:0] beat_count;
  logic [HEADER_BEATS-1:0][31:0] capture;
  logic [2:0] last_bytes;
  header_t parsed;

  logic [CELL_WORDS-1:0][31:0] assembly;
  logic [CELL_WORDS-1:0][31:0] assembly_next;
  logic [31:0] masked_data;
  logic cell_done;
  logic frame_stores;

  logic [STAGE_CELLS-1:0][CELL_BITS-1:0] stage_data;
  stage_entry_t [STAGE_CELLS-1:0] stage;
  logic [STAGE_W:0] push_ptr;
  logic [STAGE_W:0] alloc_ptr;
  logic [STAGE_W:0] pop_ptr;
  logic stage_full;
  logic push_cell;
  logic alloc_pending;
  logic alloc_tag;
  logic skip_entry;
  logic alloc_held;
  logic pop_entry;
  stage_entry_t pop_head;
  logic write_valid_q;
  logic [ALLOC_LATENCY-1:0] answer_valid;
  logic [ALLOC_LATENCY-1:0][STAGE_W-1:0] answer_entry;
  logic [STAGE_W-1:0] answer_index;
  logic answer_tag;

  logic [SLOT_W:0] slots_used;
  logic [SLOT_W-1:0] slot_next;
  logic new_frame_tracked;
  logic handle_write;
  logic [HANDLE_ADDR_W-1:0] handle_write_address;

  assign rx_tready = operational;
  assign beat = rx_tvalid && rx_tready;
  assign first_beat = beat && synced && beat_count == '0;
  assign new_frame_tracked = !info[!receive_tag].busy;
  assign tracked_now = first_beat ? new_frame_tracked : current_tracked;
  assign current_tag = first_beat ? !receive_tag : receive_tag;

  // Count the bytes on the last beat
  always_comb begin
    last_bytes = '0;
    for (int lane = 0; lane < 4; lane++) begin
      last_bytes = last_bytes + 3'(rx_tkeep[lane]);
    end
  end

  // Resynchronize on the first TLAST after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      synced <= 1'b0;
      beat_count <= '0;
    end else if (beat) begin
      if (rx_tlast) begin
        synced <= 1'b1;
        beat_count <= '0;
      end else if (synced && beat_count != '1) begin
        beat_count <= beat_count + 1'b1;
      end
    end
  end

  // Capture the header bytes
  always_ff @(posedge clk) begin
    if (first_beat) begin
      capture <= '0;
      capture[0] <= rx_tdata;
    end else if (beat && synced && beat_count < BEAT_W'(HEADER_BEATS)) begin
      capture[beat_count[2:0]] <= rx_tdata;
    end
  end

  // Parse the captured header
  always_comb begin
    logic [23:0][7:0] bytes;
    logic [15:0] outer_type;
    logic [15:0] inner_type;
    int unsigned offset;
    bytes = capture;
    outer_type = {bytes[12], bytes[13]};
    parsed = '0;
    parsed.destination = {bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]};
    parsed.vlan = outer_type == ETHERTYPE_VLAN;
    offset = parsed.vlan ? 16 : 12;
    if (parsed.vlan) begin
      parsed.pcp = bytes[14][7:5];
      parsed.vid = {bytes[14][3:0], bytes[15]};
    end
    inner_type = {bytes[offset], bytes[offset+1]};
    parsed.rtag = inner_type == ETHERTYPE_RTAG;
    if (parsed.rtag) begin
      parsed.sequence_number = {bytes[offset+4], bytes[offset+5]};
      parsed.ethertype = {bytes[offset+6], bytes[offset+7]};
      parsed.header_bytes = 5'(offset + 8);
    end else begin
      parsed.ethertype = inner_type;
      parsed.header_bytes = 5'(offset + 2);
    end
  end

  // Take the parse one clock after the header is in, or after an early TLAST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parse_start <= 1'b0;
      lookup_outstanding <= 1'b0;
      lookup_tag <= 1'b0;
    end else begin
      parse_start <= beat && synced && tracked_now
                     && (beat_count == BEAT_W'(HEADER_BEATS - 1) || (rx_tlast && beat_count < BEAT_W'(HEADER_BEATS)));
      if (lookup_accept) begin
        lookup_outstanding <= 1'b1;
        lookup_tag <= !lookup_tag;
      end else if (lookup_resp_valid) begin
        lookup_outstanding <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat && synced) begin
      start_tag <= current_tag;
    end
  end

  // Identify frames in arrival order, one at a time
  // A key loaded from the parse is held back for one clock, while the lookup registers its hash.
  assign lookup_valid = info[lookup_tag].busy && info[lookup_tag].parsed && !info[lookup_tag].looked_up
                        && !lookup_outstanding && !key_loaded;
  // The key of the frame at lookup_tag is kept in a register, so that the hash behind it starts
  // from a register: it takes the parse of that frame, or the other frame's header when the
  // lookup moves on. A first beat clears a frame's header only while it is not yet parsed, and
  // no key is offered then.
  assign lookup_accept = lookup_valid && lookup_ready;
  assign lookup_tag_next = lookup_accept ? !lookup_tag : lookup_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_loaded <= 1'b0;
    end else begin
      key_loaded <= parse_start && start_tag == lookup_tag_next;
    end
  end

  always_ff @(posedge clk) begin
    if (parse_start && start_tag == lookup_tag_next) begin
      lookup_destination_q <= parsed.destination;
      lookup_vid_q <= parsed.vid;
    end else if (lookup_accept) begin
      lookup_destination_q <= info[!lookup_tag].record.header.destination;
      lookup_vid_q <= info[!lookup_tag].record.header.vid;
    end
  end

  assign lookup_key = stream_key(lookup_destination_q, lookup_vid_q);

  // Merge the beat into the cell being assembled
  always_comb begin
    masked_data = rx_tdata;
    if (rx_tlast) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (!rx_tkeep[lane]) begin
          masked_data[8*lane+:8] = 8'd0;
        end
      end
    end
    assembly_next = (beat_count[2:0] == 3'd0) ? '0 : assembly;
    assembly_next[beat_count[2:0]] = masked_data;
  end

  always_ff @(posedge clk) begin
    if (beat && synced) begin
      assembly <= assembly_next;
    end
  end

  assign frame_stores = first_beat ? (new_frame_tracked && slots_used != (SLOT_W + 1)'(NUM_SLOTS))
                                   : (current_tracked && info[receive_tag].storing);
  assign cell_done = beat && synced && (beat_count[2:0] == 3'd7 || rx_tlast);
  assign stage_full = push_ptr == {~pop_ptr[STAGE_W], pop_ptr[STAGE_W-1:0]};
  assign push_cell = cell_done && frame_stores && !stage_full && beat_count < BEAT_W'(MAX_FRAME_BYTES / 4);

  // Allocate in stage order once the frame's account is known
  assign alloc_pending = alloc_ptr != push_ptr;
  assign alloc_tag = stage[alloc_ptr[STAGE_W-1:0]].tag;
  // An offered allocation stays offered even if a refusal arrives meanwhile
  assign skip_entry = alloc_pending && info[alloc_tag].looked_up && info[alloc_tag].record.no_buffer
                      && !alloc_held;
  assign alloc_valid = alloc_pending && info[alloc_tag].looked_up
                       && (!info[alloc_tag].record.no_buffer || alloc_held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_held <= 1'b0;
    end else begin
      alloc_held <= alloc_valid && !alloc_ready;
    end
  end
  assign alloc_account = info[alloc_tag].account;

  // Answers return a fixed number of clocks after acceptance
  assign answer_index = answer_entry[ALLOC_LATENCY-1];
  assign answer_tag = stage[answer_index].tag;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_valid <= '0;
    end else begin
      answer_valid <= {answer_valid[ALLOC_LATENCY-2:0], alloc_valid && alloc_ready};
    end
  end

  always_ff @(posedge clk) begin
    answer_entry <= {answer_entry[ALLOC_LATENCY-2:0], alloc_ptr[STAGE_W-1:0]};
  end

  // Write or discard cells in order
  assign pop_head = stage[pop_ptr[STAGE_W-1:0]];
  assign write_valid = write_valid_q;
  assign write_handle = pop_head.handle;
  assign write_data = stage_data[pop_ptr[STAGE_W-1:0]];
  assign pop_entry = pop_ptr != alloc_ptr && (pop_head.skipped || (pop_head.answered && (!pop_head.ok || write_ready)));

  // Record granted handles for the drain
  assign handle_write = answer_valid[ALLOC_LATENCY-1] && alloc_resp_valid && alloc_resp_ok;
  assign handle_write_address = {info[answer_tag].record.slot, info[answer_tag].granted};

  kgw_ram_1r1w #(
    .DEPTH(HANDLE_DEPTH),
    .WIDTH(CELL_W)
  ) u_handles (
    .clk(clk),
    .rd_en(handle_read),
    .rd_addr(handle_address),
    .rd_data(handle_data),
    .wr_en(handle_write),
    .wr_addr(handle_write_address),
    .wr_data(alloc_resp_handle)
  );

  // Advance the staging ring pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_ptr <= '0;
      alloc_ptr <= '0;
      pop_ptr <= '0;
    end else begin
      if (push_cell) begin
        push_ptr <= push_ptr + 1'b1;
      end
      if ((alloc_valid && alloc_ready) || skip_entry) begin
        alloc_ptr <= alloc_ptr + 1'b1;
      end
      if (pop_entry) begin
        pop_ptr <= pop_ptr + 1'b1;
      end
    end
  end

  // Register the write request for the ring state of the next clock
  // The request then leaves from a register, which keeps the head select off the path through
  // the buffer arbitration. The entry at the next pop pointer takes this clock's push and answer.
  always_ff @(posedge clk) begin
    logic [STAGE_W:0] pop_ptr_next;
    logic [STAGE_W:0] alloc_ptr_next;
    logic [STAGE_W-1:0] head_next;
    logic answered_next;
    logic ok_next;
    pop_ptr_next = pop_ptr + (STAGE_W + 1)'(pop_entry);
    alloc_ptr_next = alloc_ptr + (STAGE_W + 1)'((alloc_valid && alloc_ready) || skip_entry);
    head_next = pop_ptr_next[STAGE_W-1:0];
    answered_next = stage[head_next].answered;
    ok_next = stage[head_next].ok;
    if (push_cell && push_ptr[STAGE_W-1:0] == head_next) begin
      answered_next = 1'b0;
      ok_next = 1'b0;
    end
    if (answer_valid[ALLOC_LATENCY-1] && alloc_resp_valid && answer_index == head_next) begin
      answered_next = 1'b1;
      ok_next = alloc_resp_ok;
    end
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= pop_ptr_next != alloc_ptr_next && answered_next && ok_next;
    end
  end

  // Write the assembly into the free entry at the push pointer in every clock
  // The entry is read only after its push, so the write needs no push enable, and the beat's
  // valid stays off the enables of the cell flops. A handle is read only once answered.
  always_ff @(posedge clk) begin
    if (!stage_full) begin
      stage_data[push_ptr[STAGE_W-1:0]] <= assembly_next;
    end
  end

  always_ff @(posedge clk) begin
    if (push_cell) begin
      stage[push_ptr[STAGE_W-1:0]].tag <= current_tag;
      stage[push_ptr[STAGE_W-1:0]].skipped <= 1'b0;
      stage[push_ptr[STAGE_W-1:0]].answered <= 1'b0;
      stage[push_ptr[STAGE_W-1:0]].ok <= 1'b0;
    end
    if (skip_entry) begin
      stage[alloc_ptr[STAGE_W-1:0]].skipped <= 1'b1;
    end
    if (answer_valid[ALLOC_LATENCY-1] && alloc_resp_valid) begin
      stage[answer_index].answered <= 1'b1;
      stage[answer_index].ok <= alloc_resp_ok;
      stage[answer_index].handle <= alloc_resp_handle;
    end
  end

  // Track the frames, at most two per context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      receive_tag <= 1'b1;
      retire_tag <= 1'b0;
      current_tracked <= 1'b0;
      overruns <= '0;
      slots_used <= '0;
      slot_next <= '0;
      for (int tag = 0; tag < 2; tag++) begin
        info[tag].busy <= 1'b0;
        info[tag].ended <= 1'b0;
        info[tag].parsed <= 1'b0;
        info[tag].looked_up <= 1'b0;
        info[tag].storing <= 1'b0;
        info[tag].in_stage <= '0;
      end
    end else begin
      if (first_beat) begin
        current_tracked <= new_frame_tracked;
        if (new_frame_tracked) begin
          receive_tag <= !receive_tag;
          info[!receive_tag].busy <= 1'b1;
          info[!receive_tag].parsed <= 1'b0;
          info[!receive_tag].ended <= 1'b0;
          info[!receive_tag].looked_up <= 1'b0;
          info[!receive_tag].storing <= frame_stores;
          info[!receive_tag].granted <= '0;
          info[!receive_tag].record <= '0;
          info[!receive_tag].record.has_slot <= frame_stores;
          info[!receive_tag].record.no_buffer <= !frame_stores;
          info[!receive_tag].record.slot <= slot_next;
          info[!receive_tag].record.gate_state <= gate_state;
          info[!receive_tag].record.rx_time <= linear_time;
          info[!receive_tag].record.rx_seconds <= ptp_seconds;
          info[!receive_tag].record.rx_nanos <= ptp_nanos;
        end else if (overruns != '1) begin
          overruns <= overruns + 1'b1;
        end
        if (frame_stores) begin
          slot_next <= slot_next + 1'b1;
        end
      end

      // Frame length, status and storing limits
      if (beat && synced && tracked_now) begin
        if (cell_done && frame_stores && !push_cell) begin
          info[current_tag].storing <= 1'b0;
          info[current_tag].record.no_buffer <=
              !(beat_count >= BEAT_W'(MAX_FRAME_BYTES / 4));
          info[current_tag].record.too_long <= beat_count >= BEAT_W'(MAX_FRAME_BYTES / 4);
        end
        if (beat_count >= BEAT_W'(MAX_FRAME_BYTES / 4)) begin
          info[current_tag].record.too_long <= 1'b1;
        end
        if (rx_tlast) begin
          info[current_tag].ended <= 1'b1;
          info[current_tag].record.mac_error <= rx_tuser;
          info[current_tag].record.length <=
              FRAME_LEN_W'({beat_count, 2'b00}) + FRAME_LEN_W'(last_bytes);
        end
      end

      // Parsed header of the frame
      if (parse_start) begin
        info[start_tag].parsed <= 1'b1;
        info[start_tag].record.header <= parsed;
      end

      // Identification answer fixes the account
      if (lookup_resp_valid) begin
        info[!lookup_tag].looked_up <= 1'b1;
        info[!lookup_tag].record.lookup <= lookup_resp;
        info[!lookup_tag].account <= (lookup_resp.hit && lookup_resp.filter.container) ? account_t'(lookup_resp.stream)
                                                                                       : ACCOUNT_PORT_TO_HOST;
      end

      // Cells in the staging ring per frame
      for (int tag = 0; tag < 2; tag++) begin
        info[tag].in_stage <= info[tag].in_stage
                              + (STAGE_W + 1)'(push_cell && current_tag == 1'(tag))
                              - (STAGE_W + 1)'(pop_entry && pop_head.tag == 1'(tag));
      end

      // Count granted cells, a refusal ends storing
      if (answer_valid[ALLOC_LATENCY-1] && alloc_resp_valid) begin
        if (alloc_resp_ok) begin
          info[answer_tag].granted <= info[answer_tag].granted + 1'b1;
          info[answer_tag].record.cells <= info[answer_tag].granted + 1'b1;
        end else begin
          info[answer_tag].storing <= 1'b0;
          info[answer_tag].record.no_buffer <= 1'b1;
        end
      end

      // Hand the oldest frame to the verdict
      if (frame_valid && frame_ready) begin
        if (info[retire_tag].busy) begin
          info[retire_tag].busy <= 1'b0;
          retire_tag <= !retire_tag;
        end else begin
          overruns <= overruns - 1'b1;
        end
      end

      if (slot_release && !(first_beat && frame_stores)) begin
        slots_used <= slots_used - 1'b1;
      end else if (!slot_release && first_beat && frame_stores) begin
        slots_used <= slots_used + 1'b1;
      end
    end
  end

  // An overrun frame is reported with no header and no cells. A frame waits for the port's write
  // queue to pass its cells to the buffer, so that no free or read of a cell overtakes its write.
  always_comb begin
    frame = info[retire_tag].record;
    frame_valid = 1'b0;
    if (info[retire_tag].busy) begin
      frame_valid = info[retire_tag].ended && info[retire_tag].looked_up && info[retire_tag].in_stage == '0
                    && !writes_queued && !lookup_outstanding;
    end else if (overruns != '0) begin
      frame_valid = 1'b1;
      frame = '0;
      frame.no_buffer = 1'b1;
      frame.overrun = 1'b1;
    end
  end

endmodule
