// Two-port RAM wrapper

// A read of the address written in the same clock returns the old data, so clients forward.
module kgw_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data
);

  localparam int AW = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;

  // Routing and pin access cost of each extra macro, 0.1 um2 units
  localparam int MACRO_OVERHEAD = 500;
  localparam int NUM_KINDS = 3;

  // Register file catalogue
  function automatic int kind_depth(input int kind);
    case (kind)
      0: return 32;
      1: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int kind_width(input int kind);
    case (kind)
      0: return 46;
      default: return 64;
    endcase
  endfunction

  // Placed area with a 2 um halo, in 0.1 um2 units, from the macros' LEF sizes
  function automatic int kind_area(input int kind);
    case (kind)
      0: return 2097;
      1: return 3955;
      default: return 4647;
    endcase
  endfunction

  // Pick the tile of least placed area, then the fewest macros
  function automatic int best_kind();
    int best;
    int best_cost;
    int best_count;
    best = 0;
    best_cost = 0;
    best_count = 0;
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      int rows;
      int columns;
      int count;
      int cost;
      rows = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
      columns = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
      count = rows * columns;
      cost = count * (kind_area(kind) + MACRO_OVERHEAD);
      if (kind == 0 || cost < best_cost || (cost == best_cost && count < best_count)) begin
        best = kind;
        best_cost = cost;
        best_count = count;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    if (DEPTH == (1 << AW)) begin : g_full

      always_ff @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
      end

    end else begin : g_partial

      // Decode every word, so addresses past the last word select nothing
      always_ff @(posedge clk) begin
        for (int index = 0; index < DEPTH; index++) begin
          if (wr_en && wr_addr == AW'(index)) begin
            mem[index] <= wr_data;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_data <= '0;
          for (int index = 0; index < DEPTH; index++) begin
            if (rd_addr == AW'(index)) begin
              rd_data <= mem[index];
            end
          end
        end
      end

    end

  end else begin : g_macros

    localparam int KIND = best_kind();
    localparam int MACRO_DEPTH = kind_depth(KIND);
    localparam int MACRO_WIDTH = kind_width(KIND);
    localparam int MACRO_AW = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PAD_WIDTH = COLS * MACRO_WIDTH;

    logic [MACRO_AW-1:0] macro_rd_addr;
    logic [MACRO_AW-1:0] macro_wr_addr;
    logic [PAD_WIDTH-1:0] macro_wr_data;
    logic [ROWS-1:0][PAD_WIDTH-1:0] row_rd_data;
    logic [ROWS-1:0] row_rd_en;
    logic [ROWS-1:0] row_wr_en;

    // Pad the write data to whole macros
    assign macro_wr_data = PAD_WIDTH'(wr_data);

    if (ROWS == 1) begin : g_one_row

      assign macro_rd_addr = MACRO_AW'(rd_addr);
      assign macro_wr_addr = MACRO_AW'(wr_addr);
      assign row_rd_en = rd_en;
      assign row_wr_en = wr_en;
      assign rd_data = row_rd_data[0][WIDTH-1:0];

    end else begin : g_rows

      localparam int ROW_W = AW - MACRO_AW;

      logic [ROW_W-1:0] rd_row;
      logic [ROW_W-1:0] wr_row;
      logic [ ROWS-1:0] read_select;

      assign macro_rd_addr = rd_addr[MACRO_AW-1:0];
      assign macro_wr_addr = wr_addr[MACRO_AW-1:0];
      assign rd_row = rd_addr[AW-1:MACRO_AW];
      assign wr_row = wr_addr[AW-1:MACRO_AW];

      // Enable one row on each port
      always_comb begin
        for (int index = 0; index < ROWS; index++) begin
          row_rd_en[index] = rd_en && (rd_row == ROW_W'(index));
          row_wr_en[index] = wr_en && (wr_row == ROW_W'(index));
        end
      end

      // Remember the row being read for the output mux
      // The select is one-hot over the rows that exist, so a row count that is not a power of
      // two never indexes past the last row.
      always_ff @(posedge clk) begin
        if (rd_en) begin
          read_select <= row_rd_en;
        end
      end

      always_comb begin
        rd_data = '0;
        for (int index = 0; index < ROWS; index++) begin
          rd_data |= row_rd_data[index][WIDTH-1:0] & {WIDTH{read_select[index]}};
        end
      end

    end

    // Macro array
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar col_index = 0; col_index < COLS; col_index++) begin : g_col

        logic [MACRO_WIDTH-1:0] tile_wr_data;
        logic [MACRO_WIDTH-1:0] tile_rd_data;

        assign tile_wr_data = macro_wr_data[col_index*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rd_data[row_index][col_index*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd_data;

        // Write whole words through an all-ones mask
        case (KIND)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .ren_in(row_rd_en[row_index]),
                .raddr_in(macro_rd_addr),
                .rdata_out(tile_rd_data),
                .wclk(clk),
                .wen_in(row_wr_en[row_index]),
                .waddr_in(macro_wr_addr),
                .wdata_in(tile_wr_data),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(row_rd_en[row_index]),
                .raddr_in(macro_rd_addr),
                .rdata_out(tile_rd_data),
                .wclk(clk),
                .wen_in(row_wr_en[row_index]),
                .waddr_in(macro_wr_addr),
                .wdata_in(tile_wr_data),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(row_rd_en[row_index]),
                .raddr_in(macro_rd_addr),
                .rdata_out(tile_rd_data),
                .wclk(clk),
                .wen_in(row_wr_en[row_index]),
                .waddr_in(macro_wr_addr),
                .wdata_in(tile_wr_data),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end
        endcase

      end
    end

  end

endmodule
