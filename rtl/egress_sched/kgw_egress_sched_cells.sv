// Egress cell access

module kgw_egress_sched_cells
  import kgw_pkg::*;
  import kgw_egress_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic [3:0] link_req_valid,
  input cell_t [3:0] link_req_handle,
  output logic [3:0] link_req_grant,
  output logic [3:0] link_resp_valid,
  output cell_t link_resp_next,

  input logic link_write_valid,
  input cell_t link_write_handle,
  input cell_t link_write_next,
  output logic link_write_ready,

  input logic [2:0] read_req_valid,
  input cell_t [2:0] read_req_handle,
  input logic [TC_W-1:0] read_req_tc,
  output logic [2:0] read_req_grant,
  output logic read_resp_valid,
  output read_tag_t read_resp_tag,
  output logic [CELL_BITS-1:0] read_resp_data,

  input logic [3:0] free_req_valid,
  input cell_t [3:0] free_req_handle,
  output logic [3:0] free_req_grant,

  output logic buf_read_valid,
  output cell_t buf_read_handle,
  input logic buf_read_ready,
  input logic buf_read_resp_valid,
  input logic [CELL_BITS-1:0] buf_read_resp_data,
  output logic buf_free_valid,
  output cell_t buf_free_handle,
  input logic buf_free_ready,

  output logic [$clog2(READ_TAG_DEPTH+1)-1:0] reads_outstanding
);

  logic link_ram_enable;
  logic link_ram_write;
  cell_t link_ram_addr;
  cell_t link_ram_write_data;
  cell_t link_ram_read_data;
  logic [3:0] link_granted;

  logic read_load;
  logic [2:0] read_pick;
  read_tag_t read_tag_new;
  logic tag_in_ready;
  logic tag_out_valid;
  read_tag_t tag_out;

  logic free_load;
  logic [3:0] free_pick;

  // Grant the link RAM to engine reads, the class write, staging, then the drop walker.
  // The write goes ahead of staging so that staging never reads a pointer still to be written.
  always_comb begin
    link_req_grant = '0;
    link_write_ready = 1'b0;
    if (link_req_valid[0]) begin
      link_req_grant[0] = 1'b1;
    end else if (link_req_valid[1]) begin
      link_req_grant[1] = 1'b1;
    end else if (link_write_valid) begin
      link_write_ready = 1'b1;
    end else if (link_req_valid[2]) begin
      link_req_grant[2] = 1'b1;
    end else if (link_req_valid[3]) begin
      link_req_grant[3] = 1'b1;
    end
  end

  // Link RAM port
  assign link_ram_enable = (|link_req_grant) || link_write_ready;
  assign link_ram_write = link_write_ready;

  always_comb begin
    link_ram_addr = link_write_handle;
    for (int requester = 3; requester >= 0; requester--) begin
      if (link_req_grant[requester]) begin
        link_ram_addr = link_req_handle[requester];
      end
    end
  end

  assign link_ram_write_data = link_write_next;

  kgw_ram_sp #(
    .DEPTH(NUM_CELLS),
    .WIDTH(CELL_W)
  ) u_links (
    .clk(clk),
    .en(link_ram_enable),
    .we(link_ram_write),
    .addr(link_ram_addr),
    .wdata(link_ram_write_data),
    .rdata(link_ram_read_data)
  );

  // Answer link reads a clock later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_granted <= '0;
    end else begin
      link_granted <= link_req_grant;
    end
  end

  assign link_resp_valid = link_granted;
  assign link_resp_next = link_ram_read_data;

  // Grant buffer reads to express, preemptable, then staging
  always_comb begin
    read_pick = '0;
    if (read_req_valid[0]) begin
      read_pick[0] = 1'b1;
    end else if (read_req_valid[1]) begin
      read_pick[1] = 1'b1;
    end else if (read_req_valid[2]) begin
      read_pick[2] = 1'b1;
    end
  end

  // Load a read while the tag queue has room
  assign read_load = (|read_pick) && tag_in_ready && (!buf_read_valid || buf_read_ready);
  assign read_req_grant = read_load ? read_pick : '0;

  // Tag the read with its reader
  always_comb begin
    read_tag_new.reader = READER_STAGE;
    read_tag_new.tc = read_req_tc;
    read_tag_new.handle = read_req_handle[2];
    if (read_pick[0]) begin
      read_tag_new.reader = READER_EXPRESS;
      read_tag_new.handle = read_req_handle[0];
    end else if (read_pick[1]) begin
      read_tag_new.reader = READER_PREEMPT;
      read_tag_new.handle = read_req_handle[1];
    end
  end

  // Buffer read request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_read_valid <= 1'b0;
    end else if (read_load) begin
      buf_read_valid <= 1'b1;
    end else if (buf_read_ready) begin
      buf_read_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_load) begin
      buf_read_handle <= read_tag_new.handle;
    end
  end

  // Tags of reads in flight, answered in order
  kgw_fifo #(
    .WIDTH($bits(read_tag_t)),
    .DEPTH(READ_TAG_DEPTH)
  ) u_read_tags (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(read_load),
    .in_ready(tag_in_ready),
    .in_data(read_tag_new),
    .out_valid(tag_out_valid),
    .out_ready(buf_read_resp_valid),
    .out_data(tag_out),
    .count(reads_outstanding)
  );

  // Return answers with their tags
  assign read_resp_valid = buf_read_resp_valid && tag_out_valid;
  assign read_resp_tag = tag_out;
  assign read_resp_data = buf_read_resp_data;

  // Grant frees to the engines, the drop walker, then intake
  always_comb begin
    free_pick = '0;
    for (int requester = 3; requester >= 0; requester--) begin
      if (free_req_valid[requester]) begin
        free_pick = 4'(1 << requester);
      end
    end
  end

  // Load a free once the port is clear
  assign free_load = (|free_pick) && (!buf_free_valid || buf_free_ready);
  assign free_req_grant = free_load ? free_pick : '0;

  // Buffer free request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_free_valid <= 1'b0;
    end else if (free_load) begin
      buf_free_valid <= 1'b1;
    end else if (buf_free_ready) begin
      buf_free_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int requester = 3; requester >= 0; requester--) begin
      if (free_load && free_pick[requester]) begin
        buf_free_handle <= free_req_handle[requester];
      end
    end
  end

endmodule
