// Two-port RAM wrapper check

module ram_1r1w_check #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 16,
    parameter int EXPECT_ROWS = 0
) (
    input  logic  clk,
    input  logic  start,
    input  string mode,
    input  int    cycles,
    output logic  done,
    output int    errors,
    output int    reads_checked
);

  localparam int AW = $clog2(DEPTH);

  logic rd_en;
  logic [AW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [AW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  kgw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // Check the mapping this instance is meant to cover
  int rows_seen;
  if (EXPECT_ROWS == 0) begin : g_expect_flops
    assign rows_seen = 0;
  end else begin : g_expect_macros
    assign rows_seen = u_dut.g_macros.ROWS;
  end

  logic [WIDTH-1:0] model[DEPTH];
  bit known[DEPTH];
  logic [WIDTH-1:0] held;
  bit held_valid;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk;
    chunk = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (bit_index % 32 == 0) begin
        chunk = $urandom;
      end
      word[bit_index] = chunk[bit_index%32];
    end
    return word;
  endfunction

  function automatic void error(string message);
    errors++;
    if (errors <= 5) begin
      $display("ERROR: ram_1r1w %0dx%0d %s", DEPTH, WIDTH, message);
    end
  endfunction

  // Drive one clock, then check the read it made against the model
  // A read of the address written in the same clock returns the old word.
  task automatic step(bit read, int read_addr, bit write, int write_addr, logic [WIDTH-1:0] word);
    rd_en   = read;
    rd_addr = AW'(read_addr);
    wr_en   = write;
    wr_addr = AW'(write_addr);
    wr_data = word;
    @(posedge clk);
    #1;
    if (read) begin
      if (known[read_addr]) begin
        reads_checked++;
        if (rd_data !== model[read_addr]) begin
          error($sformatf("read of %0d gave %h, expected %h", read_addr, rd_data, model[read_addr]
                ));
        end
      end
      held = rd_data;
      held_valid = known[read_addr];
    end else if (held_valid && rd_data !== held) begin
      error($sformatf("read data changed from %h to %h without a read", held, rd_data));
    end
    if (write) begin
      model[write_addr] = word;
      known[write_addr] = 1'b1;
    end
  endtask

  // Fill, read up, hold, then overwrite and read down
  task automatic sweep();
    for (int addr = 0; addr < DEPTH; addr++) begin
      step(1'b0, 0, 1'b1, addr, random_word());
    end
    for (int addr = 0; addr < DEPTH; addr++) begin
      step(1'b1, addr, 1'b0, 0, '0);
    end
    repeat (4) step(1'b0, 0, 1'b1, DEPTH - 1, random_word());
    for (int addr = DEPTH - 1; addr >= 0; addr--) begin
      step(1'b1, addr, 1'b1, addr, random_word());
      step(1'b1, addr, 1'b0, 0, '0);
    end
  endtask

  // Random reads and writes, mostly of written words, with same-address collisions
  task automatic random_traffic();
    for (int cycle = 0; cycle < cycles; cycle++) begin
      bit read;
      bit write;
      int read_addr;
      int write_addr;
      read = $urandom_range(99) < 70;
      write = $urandom_range(99) < 50;
      read_addr = $urandom_range(DEPTH - 1);
      write_addr = ($urandom_range(99) < 20) ? read_addr : $urandom_range(DEPTH - 1);
      step(read, read_addr, write, write_addr, random_word());
    end
  endtask

  initial begin
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    held = '0;
    held_valid = 1'b0;
    wait (start);
    @(posedge clk);
    #1;
    if (rows_seen != EXPECT_ROWS) begin
      error($sformatf("mapped to %0d macro rows, expected %0d", rows_seen, EXPECT_ROWS));
    end
    if (mode == "sweep") begin
      sweep();
    end else begin
      random_traffic();
    end
    rd_en = 1'b0;
    wr_en = 1'b0;
    done  = 1'b1;
  end

endmodule
