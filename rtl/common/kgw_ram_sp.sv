// Single-port RAM wrapper

// rdata is undefined in the clock after a write, so clients must not use it.
module kgw_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int AW = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;

  // Routing and pin access cost of each extra macro, 0.1 um2 units
  localparam int MACRO_OVERHEAD = 500;
  localparam int NUM_KINDS = 9;

  // Macro catalogue
  function automatic int kind_depth(input int kind);
    case (kind)
      0: return 64;
      1: return 64;
      2: return 64;
      3: return 64;
      4: return 128;
      5: return 256;
      6: return 256;
      7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int kind_width(input int kind);
    case (kind)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  // Placed area with a 2 um halo, in 0.1 um2 units, from the macros' LEF sizes
  function automatic int kind_area(input int kind);
    case (kind)
      0: return 1446;
      1: return 1711;
      2: return 1863;
      3: return 18923;
      4: return 5304;
      5: return 5686;
      6: return 5948;
      7: return 32780;
      default: return 41507;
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
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata <= mem[addr];
          end
        end
      end

    end else begin : g_partial

      // Decode every word, so addresses past the last word select nothing
      always_ff @(posedge clk) begin
        if (en && we) begin
          for (int index = 0; index < DEPTH; index++) begin
            if (addr == AW'(index)) begin
              mem[index] <= wdata;
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        if (en && !we) begin
          rdata <= '0;
          for (int index = 0; index < DEPTH; index++) begin
            if (addr == AW'(index)) begin
              rdata <= mem[index];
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

    logic [MACRO_AW-1:0] macro_addr;
    logic [PAD_WIDTH-1:0] macro_wdata;
    logic [ROWS-1:0][PAD_WIDTH-1:0] row_rdata;
    logic [ROWS-1:0] row_ce;

    // Pad the write data to whole macros
    assign macro_wdata = PAD_WIDTH'(wdata);

    if (ROWS == 1) begin : g_one_row

      assign macro_addr = MACRO_AW'(addr);
      assign row_ce = en;
      assign rdata = row_rdata[0][WIDTH-1:0];

    end else begin : g_rows

      localparam int ROW_W = AW - MACRO_AW;

      logic [ROW_W-1:0] row;
      logic [ ROWS-1:0] read_select;

      assign macro_addr = addr[MACRO_AW-1:0];
      assign row = addr[AW-1:MACRO_AW];

      // Enable one row
      always_comb begin
        for (int index = 0; index < ROWS; index++) begin
          row_ce[index] = en && (row == ROW_W'(index));
        end
      end

      // Remember the row being read for the output mux
      // The select is one-hot over the rows that exist, so a row count that is not a power of
      // two never indexes past the last row.
      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_select <= row_ce;
        end
      end

      always_comb begin
        rdata = '0;
        for (int index = 0; index < ROWS; index++) begin
          rdata |= row_rdata[index][WIDTH-1:0] & {WIDTH{read_select[index]}};
        end
      end

    end

    // Macro array
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar col_index = 0; col_index < COLS; col_index++) begin : g_col

        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = macro_wdata[col_index*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row_index][col_index*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (KIND)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk(clk),
                .ce_in(row_ce[row_index]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk(clk),
                .ce_in(row_ce[row_index]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk(clk),
                .ce_in(row_ce[row_index]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(row_ce[row_index]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(row_ce[row_index]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(row_ce[row_index]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk(clk),
                .ce_in(row_ce[row_index]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(row_ce[row_index]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(row_ce[row_index]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
        endcase

      end
    end

  end

endmodule
