// Random traffic and model for one two-port RAM

module common_ram_1r1w_agent #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 16
) (
    input  logic clk,
    input  logic start,
    input  int   cycles,
    output logic done,
    output int   errors,
    output int   reads_checked,
    output int   collisions_checked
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

  logic [WIDTH-1:0] model[DEPTH];
  bit known[DEPTH];
  int written[$];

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

  initial begin
    bit read_pending;
    bit expect_known;
    bit collision;
    logic [WIDTH-1:0] expected;
    int expected_addr;

    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    collisions_checked = 0;
    read_pending = 1'b0;
    expect_known = 1'b0;
    collision = 1'b0;
    expected = '0;
    expected_addr = 0;

    wait (start);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      #1;

      // Drive both ports, sometimes at one address
      rd_en   = $urandom_range(99) < 70;
      wr_en   = $urandom_range(99) < 60;
      wr_addr = AW'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      if (written.size() != 0 && $urandom_range(99) < 70) begin
        rd_addr = AW'(written[$urandom_range(written.size()-1)]);
      end else begin
        rd_addr = AW'($urandom_range(DEPTH - 1));
      end
      if ($urandom_range(99) < 20) begin
        wr_addr = rd_addr;
      end
      #1;

      // Check the read issued last clock while the next access is on the ports
      if (read_pending && expect_known) begin
        reads_checked++;
        if (collision) begin
          collisions_checked++;
        end
        if (rd_data !== expected) begin
          errors++;
          if (errors <= 5) begin
            $display("ERROR: ram_1r1w %0dx%0d read of %0d gave %h, expected %h%s", DEPTH, WIDTH,
                     expected_addr, rd_data, expected,
                     collision ? " (written in the same clock)" : "");
          end
        end
      end

      // The read sees the word from before this clock's write
      read_pending = rd_en;
      expect_known = known[rd_addr];
      expected = model[rd_addr];
      expected_addr = int'(rd_addr);
      collision = wr_en && (wr_addr == rd_addr);
      if (wr_en) begin
        model[wr_addr] = wr_data;
        if (!known[wr_addr]) begin
          written.push_back(int'(wr_addr));
        end
        known[wr_addr] = 1'b1;
      end
    end

    @(posedge clk);
    #1;
    rd_en = 1'b0;
    wr_en = 1'b0;
    done  = 1'b1;
  end

endmodule
