// Single-port RAM wrapper check

module ram_sp_check #(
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

  logic en;
  logic we;
  logic [AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  kgw_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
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
      $display("ERROR: ram_sp %0dx%0d %s", DEPTH, WIDTH, message);
    end
  endfunction

  // Drive one clock, then check a read against the model
  // Read data is undefined after a write, so it is held only across idle clocks.
  task automatic step(bit enable, bit write, int address, logic [WIDTH-1:0] word);
    en = enable;
    we = write;
    addr = AW'(address);
    wdata = word;
    @(posedge clk);
    #1;
    if (enable && !write) begin
      if (known[address]) begin
        reads_checked++;
        if (rdata !== model[address]) begin
          error($sformatf("read of %0d gave %h, expected %h", address, rdata, model[address]));
        end
      end
      held = rdata;
      held_valid = known[address];
    end else if (enable) begin
      model[address] = word;
      known[address] = 1'b1;
      held_valid = 1'b0;
    end else if (held_valid && rdata !== held) begin
      error($sformatf("read data changed from %h to %h without an access", held, rdata));
    end
  endtask

  // Fill, read up, hold, then overwrite and read down
  task automatic sweep();
    for (int address = 0; address < DEPTH; address++) begin
      step(1'b1, 1'b1, address, random_word());
    end
    for (int address = 0; address < DEPTH; address++) begin
      step(1'b1, 1'b0, address, '0);
    end
    repeat (4) step(1'b0, 1'b0, 0, random_word());
    for (int address = DEPTH - 1; address >= 0; address--) begin
      step(1'b1, 1'b1, address, random_word());
      step(1'b1, 1'b0, address, '0);
      step(1'b0, 1'b0, 0, '0);
    end
  endtask

  // Random reads and writes, mostly of written words
  task automatic random_traffic();
    int written[$];
    for (int cycle = 0; cycle < cycles; cycle++) begin
      bit enable;
      bit write;
      int address;
      enable = $urandom_range(99) < 85;
      write  = $urandom_range(99) < 40;
      if (!write && written.size() != 0 && $urandom_range(99) < 80) begin
        address = written[$urandom_range(written.size()-1)];
      end else begin
        address = $urandom_range(DEPTH - 1);
      end
      if (enable && write && !known[address]) begin
        written.push_back(address);
      end
      step(enable, write, address, random_word());
    end
  endtask

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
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
    en   = 1'b0;
    done = 1'b1;
  end

endmodule
