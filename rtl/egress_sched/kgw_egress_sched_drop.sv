// Egress head drop walker

module kgw_egress_sched_drop
  import kgw_pkg::*;
  import kgw_egress_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic start,
  input frame_desc_t start_desc,
  input cell_t start_next,
  output logic busy,

  output logic link_valid,
  output cell_t link_handle,
  input logic link_grant,
  input logic link_resp_valid,
  input cell_t link_resp_next,

  output logic free_valid,
  output cell_t free_handle,
  input logic free_grant
);

  cell_t current;
  cell_t following;
  logic following_known;
  logic link_requested;
  logic [7:0] left;
  logic unused_fields;

  // Unused fields
  assign unused_fields = ^{start_desc.container_time, start_desc.from_host, start_desc.timestamp_request,
                           start_desc.timestamp_tag, start_desc.stream, start_desc.best_effort};

  // Read each cell's successor before freeing it, because a freed cell can return to this port
  assign link_valid = busy && left > 8'd1 && !following_known && !link_requested;
  assign link_handle = current;
  assign free_valid = busy && (left == 8'd1 || following_known);
  assign free_handle = current;

  // Walk state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      following_known <= 1'b0;
      link_requested <= 1'b0;
    end else if (start) begin
      busy <= 1'b1;
      following_known <= frame_cells(start_desc.length) > 8'd1;
      link_requested <= 1'b0;
    end else if (busy) begin
      if (link_valid && link_grant) begin
        link_requested <= 1'b1;
      end
      if (link_resp_valid) begin
        following_known <= 1'b1;
        link_requested <= 1'b0;
      end
      if (free_valid && free_grant) begin
        busy <= left > 8'd1;
        following_known <= 1'b0;
      end
    end
  end

  // Step to the next cell after each free
  always_ff @(posedge clk) begin
    if (start) begin
      current <= start_desc.head;
      following <= start_next;
      left <= frame_cells(start_desc.length);
    end else if (busy) begin
      if (link_resp_valid) begin
        following <= link_resp_next;
      end
      if (free_valid && free_grant) begin
        current <= following;
        left <= left - 8'd1;
      end
    end
  end

endmodule
