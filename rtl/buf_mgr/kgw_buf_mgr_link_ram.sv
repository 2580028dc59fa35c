// Buffer link RAM

module kgw_buf_mgr_link_ram
  import kgw_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = 10
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               enable,
    input  logic [NUM_CLIENTS-1:0]             write_valid,
    output logic [NUM_CLIENTS-1:0]             write_ready,
    input  logic [NUM_CLIENTS-1:0][CELL_W-1:0] write_handle,
    input  logic [NUM_CLIENTS-1:0][CELL_W-1:0] write_next,
    input  logic [NUM_CLIENTS-1:0]             read_valid,
    output logic [NUM_CLIENTS-1:0]             read_ready,
    input  logic [NUM_CLIENTS-1:0][CELL_W-1:0] read_handle,
    output logic [NUM_CLIENTS-1:0]             read_resp_valid,
    output logic [NUM_CLIENTS-1:0][CELL_W-1:0] read_resp_next
);

  localparam int unsigned CLIENT_W = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;
  localparam int unsigned REQUESTERS = 2 * NUM_CLIENTS;
  localparam int unsigned REQUESTER_W = $clog2(REQUESTERS);

  logic [REQUESTERS-1:0] request;
  logic [REQUESTERS-1:0] grant;
  logic [REQUESTER_W-1:0] grant_index;
  cell_t granted_handle;
  cell_t granted_next;

  logic access_valid;
  logic access_write;
  cell_t access_handle;
  cell_t access_next;
  logic [CLIENT_W-1:0] access_client;

  logic read_returning;
  logic [CLIENT_W-1:0] read_client;
  cell_t ram_rdata;

  // One link access per clock over all clients
  assign request = enable ? {read_valid, write_valid} : '0;

  kgw_rr_arb #(
      .N(REQUESTERS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(request),
      .advance(1'b1),
      .grant(grant),
      .grant_index(grant_index)
  );

  assign write_ready = grant[NUM_CLIENTS-1:0];
  assign read_ready  = grant[REQUESTERS-1:NUM_CLIENTS];

  // Select the granted request
  always_comb begin
    granted_handle = '0;
    granted_next   = '0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      granted_handle = granted_handle
          | ({CELL_W{grant[client]}} & write_handle[client])
          | ({CELL_W{grant[NUM_CLIENTS+client]}} & read_handle[client]);
      granted_next = granted_next | ({CELL_W{grant[client]}} & write_next[client]);
    end
  end

  // Register the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_valid   <= 1'b0;
      read_returning <= 1'b0;
    end else begin
      access_valid   <= |grant;
      read_returning <= access_valid && !access_write;
    end
  end

  always_ff @(posedge clk) begin
    if (|grant) begin
      access_write <= grant_index < REQUESTER_W'(NUM_CLIENTS);
      access_handle <= granted_handle;
      access_next <= granted_next;
      access_client <= (grant_index < REQUESTER_W'(NUM_CLIENTS))
          ? CLIENT_W'(grant_index) : CLIENT_W'(grant_index - REQUESTER_W'(NUM_CLIENTS));
    end
    if (access_valid) begin
      read_client <= access_client;
    end
  end

  kgw_ram_sp #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_W)
  ) u_ram (
      .clk(clk),
      .en(access_valid),
      .we(access_write),
      .addr(access_handle),
      .wdata(access_next),
      .rdata(ram_rdata)
  );

  // Return the pointer to its client
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_resp_valid <= '0;
    end else begin
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        read_resp_valid[client] <= read_returning && (read_client == CLIENT_W'(client));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_returning) begin
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (read_client == CLIENT_W'(client)) begin
          read_resp_next[client] <= ram_rdata;
        end
      end
    end
  end

endmodule
