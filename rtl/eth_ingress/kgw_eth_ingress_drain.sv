// Frame sender and cell release

module kgw_eth_ingress_drain
  import kgw_pkg::*;
  import kgw_eth_ingress_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,

  // Jobs in retire order
  input  logic                                   job_valid,
  output logic                                   job_ready,
  input  job_t                                   job,
  output logic [$clog2(JOB_DEPTH+1)-1:0]         job_level,
  output logic [$clog2(HOST_LIST_CELLS+1)-1:0]   host_cells_free,
  output logic                                   host_frame_free,

  // Handle RAMs of the contexts
  output logic [NUM_CONTEXTS-1:0]                handle_read,
  output logic [HANDLE_ADDR_W-1:0]               handle_address,
  input  cell_t [NUM_CONTEXTS-1:0]               handle_data,
  output logic [NUM_CONTEXTS-1:0]                slot_release,

  // Cell release and fabric
  output logic                                   free_valid,
  input  logic                                   free_ready,
  output cell_t                                  free_handle,
  kgw_fabric_src_if.producer                     fabric
);

  localparam int unsigned OUT_DEPTH = 4;

  typedef struct packed {
    logic  send;
    logic  host;
    logic  head;
    logic  tail;
    cell_t handle;
    desc_t desc;
  } out_t;

  logic head_valid;
  job_t head_job;
  logic job_pop;
  logic [CELL_INDEX_W-1:0] read_index;
  logic issue;
  logic issued;
  out_t issued_meta;
  out_t pushed;
  logic handle_read_context;

  // Room is reserved when a read is issued, so the queue never refuses a push
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_valid;
  out_t out_head;
  logic out_pop;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_level;

  // Best-effort pending list of host frames
  typedef struct packed {
    logic  head;
    logic  tail;
    cell_t handle;
  } host_cell_t;

  logic host_cell_valid;
  host_cell_t host_cell;
  logic host_cell_pop;
  logic host_desc_valid;
  desc_t host_desc;
  logic [$clog2(HOST_LIST_CELLS+1)-1:0] host_cells_reserved;
  logic [$clog2(HOST_LIST_FRAMES+1)-1:0] host_frames_reserved;
  logic host_job_push;
  host_cell_t host_cell_in;
  // Room is reserved when a host job is queued, so these queues never refuse a push
  /* verilator lint_off UNUSEDSIGNAL */
  logic host_cell_room;
  logic host_desc_room;
  logic [$clog2(HOST_LIST_CELLS+1)-1:0] host_cell_level;
  logic [$clog2(HOST_LIST_FRAMES+1)-1:0] host_desc_level;
  /* verilator lint_on UNUSEDSIGNAL */

  kgw_fifo #(
    .WIDTH($bits(job_t)),
    .DEPTH(JOB_DEPTH)
  ) u_jobs (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(job_valid),
    .in_ready(job_ready),
    .in_data(job),
    .out_valid(head_valid),
    .out_ready(job_pop),
    .out_data(head_job),
    .count(job_level)
  );

  // Read one handle per clock while the output queue has room
  // Host cells skip that check because their room was reserved when the job was queued.
  assign issue = head_valid && head_job.cells != '0
                 && (head_job.host || (32'(out_level) + 32'(issued)) < OUT_DEPTH);
  assign job_pop = head_valid && (head_job.cells == '0 || (issue && read_index + 1'b1 == head_job.cells));
  assign handle_address = {head_job.slot, read_index};

  always_comb begin
    handle_read = '0;
    slot_release = '0;
    handle_read[head_job.context_index] = issue;
    slot_release[head_job.context_index] = job_pop;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_index <= '0;
      issued <= 1'b0;
    end else begin
      issued <= issue;
      if (job_pop) begin
        read_index <= '0;
      end else if (issue) begin
        read_index <= read_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issued_meta <= '{
        send: head_job.send,
        host: head_job.host,
        head: read_index == '0,
        tail: read_index + 1'b1 == head_job.cells,
        handle: '0,
        desc: (read_index == '0) ? head_job.desc : '0
      };
    end
  end

  always_comb begin
    pushed = issued_meta;
    pushed.handle = handle_data[0];
    if (handle_read_context) begin
      pushed.handle = handle_data[1];
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      handle_read_context <= head_job.context_index;
    end
  end

  kgw_fifo #(
    .WIDTH($bits(out_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(issued && !issued_meta.host),
    .in_ready(out_ready),
    .in_data(pushed),
    .out_valid(out_valid),
    .out_ready(out_pop),
    .out_data(out_head),
    .count(out_level)
  );

  // Send accepted frames to the unpacker on the scheduled lane and free the rest
  assign fabric.valid[VC_SCHEDULED] = out_valid && out_head.send;
  assign fabric.flit[VC_SCHEDULED] = '{
    endpoint: SINK_UNPACKER,
    head: out_head.head,
    tail: out_head.tail,
    handle: out_head.handle,
    desc: out_head.desc
  };
  assign host_job_push = job_valid && job_ready && job.host;
  assign host_cell_in = '{head: pushed.head, tail: pushed.tail, handle: pushed.handle};

  kgw_fifo #(
    .WIDTH($bits(host_cell_t)),
    .DEPTH(HOST_LIST_CELLS)
  ) u_host_cells (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(issued && issued_meta.host),
    .in_ready(host_cell_room),
    .in_data(host_cell_in),
    .out_valid(host_cell_valid),
    .out_ready(host_cell_pop),
    .out_data(host_cell),
    .count(host_cell_level)
  );

  kgw_fifo #(
    .WIDTH(DESC_W),
    .DEPTH(HOST_LIST_FRAMES)
  ) u_host_descs (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(host_job_push),
    .in_ready(host_desc_room),
    .in_data(job.desc),
    .out_valid(host_desc_valid),
    .out_ready(host_cell_pop && host_cell.tail),
    .out_data(host_desc),
    .count(host_desc_level)
  );

  // Send host frames to the host egress sink on the best-effort lane
  assign fabric.valid[VC_BEST_EFFORT] = host_cell_valid && host_desc_valid;
  assign fabric.flit[VC_BEST_EFFORT] = '{
    endpoint: SINK_HOST_EGRESS,
    head: host_cell.head,
    tail: host_cell.tail,
    handle: host_cell.handle,
    desc: host_cell.head ? host_desc : '0
  };
  assign host_cell_pop = fabric.valid[VC_BEST_EFFORT] && fabric.ready[VC_BEST_EFFORT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_cells_reserved <= '0;
      host_frames_reserved <= '0;
    end else begin
      host_cells_reserved <= host_cells_reserved
                             + (host_job_push ? $bits(host_cells_reserved)'(job.cells) : '0)
                             - $bits(host_cells_reserved)'(host_cell_pop);
      host_frames_reserved <= host_frames_reserved + $bits(host_frames_reserved)'(host_job_push)
                              - $bits(host_frames_reserved)'(host_cell_pop && host_cell.tail);
    end
  end

  assign host_cells_free = $bits(host_cells_free)'(HOST_LIST_CELLS) - host_cells_reserved;
  assign host_frame_free = 32'(host_frames_reserved) < HOST_LIST_FRAMES;
  // Host cells never enter the output queue
  logic unused_out_host;
  assign unused_out_host = out_head.host;

  assign free_valid = out_valid && !out_head.send;
  assign free_handle = out_head.handle;
  assign out_pop = out_valid && (out_head.send ? fabric.ready[VC_SCHEDULED] : free_ready);

endmodule
