// Frame descriptors and queue head prefetch

module kgw_packer_prefetch
  import kgw_pkg::*;
  import kgw_packer_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,

  // Writes from the intake and the queue pipeline
  input  logic              desc_write_valid,
  input  cell_t             desc_write_handle,
  input  record_desc_t      desc_write_data,
  input  logic              link_write_valid,
  input  cell_t             link_write_handle,
  input  cell_t             link_write_next,

  // Build control
  input  logic              build_start,
  input  time_t             now,
  input  logic [AGE_W-1:0]  max_age,
  input  logic [AGE_W-1:0]  aging_threshold,
  input  logic              flush,

  // Snapshot of each queue of the stream
  input  logic              snapshot_valid,
  input  can_ch_t           snapshot_channel,
  input  cell_t             snapshot_head,
  input  logic [CELL_COUNT_W-1:0] snapshot_count,

  // Queue heads for selection
  output logic [NUM_CAN-1:0] head_valid,
  output window_entry_t      head [NUM_CAN],
  output logic [NUM_CAN-1:0] empty,
  input  logic [NUM_CAN-1:0] pop
);

  localparam int unsigned SLOT_W = $clog2(WINDOW_DEPTH);
  localparam int unsigned FILL_W = $clog2(WINDOW_DEPTH + 1);

  time_t            now_held;
  logic [AGE_W-1:0] max_age_held;
  logic [AGE_W-1:0] threshold_held;

  logic [NUM_CAN-1:0] snapshot_seen;
  logic [NUM_CAN-1:0] inflight;
  cell_t              next_handle [NUM_CAN];
  logic [CELL_COUNT_W-1:0] remaining [NUM_CAN];
  logic [FILL_W-1:0]  reserved [NUM_CAN];
  logic [FILL_W-1:0]  fill [NUM_CAN];
  logic [SLOT_W-1:0]  read_slot [NUM_CAN];
  logic [SLOT_W-1:0]  write_slot [NUM_CAN];
  window_entry_t      window [NUM_CAN][WINDOW_DEPTH];
  window_entry_t      head_q [NUM_CAN];

  logic [NUM_CAN-1:0] eligible;
  logic [NUM_CAN-1:0] grant;
  logic [CAN_CH_W-1:0] grant_index;
  logic               issue;
  cell_t              issue_handle;

  logic               f1_valid;
  can_ch_t            f1_channel;
  cell_t              f1_handle;
  record_desc_t       f1_desc;
  cell_t              f1_next;
  logic               f2_valid;
  can_ch_t            f2_channel;
  record_ref_t        f2_record;
  time_t              f2_age;
  window_entry_t      f2_entry;

  // Store descriptors and links
  kgw_ram_1r1w #(
    .DEPTH(NUM_CELLS),
    .WIDTH($bits(record_desc_t))
  ) u_desc_ram (
    .clk(clk),
    .rd_en(issue),
    .rd_addr(issue_handle),
    .rd_data(f1_desc),
    .wr_en(desc_write_valid),
    .wr_addr(desc_write_handle),
    .wr_data(desc_write_data)
  );

  kgw_ram_1r1w #(
    .DEPTH(NUM_CELLS),
    .WIDTH(CELL_W)
  ) u_link_ram (
    .clk(clk),
    .rd_en(issue),
    .rd_addr(issue_handle),
    .rd_data(f1_next),
    .wr_en(link_write_valid),
    .wr_addr(link_write_handle),
    .wr_data(link_write_next)
  );

  // Pick a channel that has records left, room and no read in flight
  always_comb begin
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      eligible[channel] = snapshot_seen[channel] && !inflight[channel]
                          && remaining[channel] != '0
                          && reserved[channel] < FILL_W'(WINDOW_DEPTH);
    end
  end

  kgw_rr_arb #(
    .N(NUM_CAN)
  ) u_walk_arb (
    .clk(clk),
    .rst_n(rst_n),
    .req(eligible),
    .advance(1'b1),
    .grant(grant),
    .grant_index(grant_index)
  );

  assign issue = |eligible;

  // Select by the one-hot grant as an AND-OR, so each grant line drives one handle's gates
  always_comb begin
    issue_handle = '0;
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      issue_handle = issue_handle | ({CELL_W{grant[channel]}} & next_handle[channel]);
    end
  end

  // Track the walk of each channel
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      snapshot_seen <= '0;
      inflight <= '0;
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        remaining[channel] <= '0;
        reserved[channel] <= '0;
        fill[channel] <= '0;
        read_slot[channel] <= '0;
        write_slot[channel] <= '0;
      end
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
    end else begin
      f1_valid <= issue;
      f2_valid <= f1_valid;

      for (int channel = 0; channel < NUM_CAN; channel++) begin
        logic push;
        push = f2_valid && f2_channel == CAN_CH_W'(channel);

        if (snapshot_valid && snapshot_channel == CAN_CH_W'(channel)) begin
          snapshot_seen[channel] <= 1'b1;
          remaining[channel] <= snapshot_count;
        end else if (issue && grant[channel]) begin
          remaining[channel] <= remaining[channel] - 1'b1;
        end

        if (issue && grant[channel]) begin
          inflight[channel] <= 1'b1;
        end else if (f1_valid && f1_channel == CAN_CH_W'(channel)) begin
          inflight[channel] <= 1'b0;
        end

        if ((issue && grant[channel]) && !pop[channel]) begin
          reserved[channel] <= reserved[channel] + 1'b1;
        end else if (!(issue && grant[channel]) && pop[channel]) begin
          reserved[channel] <= reserved[channel] - 1'b1;
        end

        if (push && !pop[channel]) begin
          fill[channel] <= fill[channel] + 1'b1;
        end else if (!push && pop[channel]) begin
          fill[channel] <= fill[channel] - 1'b1;
        end

        if (push) begin
          write_slot[channel] <= write_slot[channel] + 1'b1;
        end
        if (pop[channel]) begin
          read_slot[channel] <= read_slot[channel] + 1'b1;
        end
      end
    end
  end

  // Hold the build settings and follow the links
  always_ff @(posedge clk) begin
    if (build_start) begin
      now_held <= now;
      max_age_held <= max_age;
      threshold_held <= aging_threshold;
    end

    if (snapshot_valid) begin
      next_handle[snapshot_channel] <= snapshot_head;
    end
    if (f1_valid) begin
      next_handle[f1_channel] <= f1_next;
    end

    if (issue) begin
      f1_channel <= grant_index;
      f1_handle <= issue_handle;
    end
  end

  // Age the fetched record, then flag it
  always_ff @(posedge clk) begin
    f2_channel <= f1_channel;
    f2_record.handle <= f1_handle;
    f2_record.cell1 <= f1_desc.cell1;
    f2_record.cell2 <= f1_desc.cell2;
    f2_record.length <= f1_desc.length;
    f2_age <= now_held - f1_desc.intake_age;
  end

  always_comb begin
    f2_entry.record = f2_record;
    f2_entry.age = f2_age[TIME_W-1] ? '0 : f2_age;
    f2_entry.expired = (max_age_held != '0) && (f2_entry.age > TIME_W'(max_age_held));
    f2_entry.aged = (threshold_held != '0) && (f2_entry.age > TIME_W'(threshold_held));
  end

  // Fill the windows
  always_ff @(posedge clk) begin
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      if (f2_valid && f2_channel == CAN_CH_W'(channel)) begin
        window[channel][write_slot[channel]] <= f2_entry;
      end
    end
  end

  // Keep each head in a register that follows its read slot
  // The register takes the entry that the window will hold at the next read slot, with this
  // clock's write forwarded, so the heads leave from registers and not from the slot select.
  always_ff @(posedge clk) begin
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      logic written;
      logic [SLOT_W-1:0] following_slot;
      window_entry_t stay_entry;
      window_entry_t advance_entry;
      window_entry_t first_entry;
      written = f2_valid && f2_channel == CAN_CH_W'(channel);
      following_slot = read_slot[channel] + 1'b1;
      stay_entry = (written && write_slot[channel] == read_slot[channel]) ? f2_entry
                                                                          : window[channel][read_slot[channel]];
      advance_entry = (written && write_slot[channel] == following_slot) ? f2_entry
                                                                         : window[channel][following_slot];
      first_entry = (written && write_slot[channel] == '0) ? f2_entry : window[channel][0];
      if (!rst_n || flush) begin
        head_q[channel] <= first_entry;
      end else if (pop[channel]) begin
        head_q[channel] <= advance_entry;
      end else begin
        head_q[channel] <= stay_entry;
      end
    end
  end

  // Present the heads
  always_comb begin
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      head_valid[channel] = fill[channel] != '0;
      head[channel] = head_q[channel];
      empty[channel] = snapshot_seen[channel] && remaining[channel] == '0
                       && reserved[channel] == '0;
    end
  end

endmodule
