// Unpacker record walk

module kgw_unpacker_walk
  import kgw_pkg::*;
#(
    parameter int MAX_CELLS = 64
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start_check,
    input  logic                           start_emit,
    input  logic [FRAME_LEN_W-1:0]         frame_length,
    input  logic                           window_valid,
    input  logic [$clog2(MAX_CELLS):0]     window_index,
    input  logic [CELL_BITS-1:0]           window_low,
    input  logic [CELL_BITS-1:0]           window_high,
    output logic                           advance,
    output logic                           check_done,
    output drop_reason_e                   check_reason,
    output logic [10:0]                    record_bytes_total,
    output logic [LINEAR_W-1:0]            container_time,
    output logic                           emit_done,
    output logic                           record_valid,
    input  logic                           record_ready,
    output logic [3*CELL_BITS-1:0]         record_cells,
    output logic [RECORD_LEN_W-1:0]        record_length,
    output can_header_t                    record_header
);

  localparam int INDEX_W = $clog2(MAX_CELLS) + 1;
  localparam int WORD_W = INDEX_W + 3;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_HEADER,
    WALK_CHECK,
    WALK_EMIT,
    WALK_EMIT_END
  } walk_state_e;

  walk_state_e state;
  logic [10:0] position;
  logic [7:0] found;
  logic [7:0] count;
  logic [1:0] part;
  logic [RECORD_LEN_W-1:0] length_held;
  logic [WORD_W-1:0] start_word;
  logic [INDEX_W-1:0] target_index;
  logic [2:0] shift;
  logic at_target;
  logic [31:0] word0;
  logic [31:0] word1;
  logic [31:0] header_version_word;
  logic [31:0] header_length_word;
  logic [7:0] length_byte;
  logic [10:0] remaining;
  logic [10:0] field_bytes;
  logic [FRAME_LEN_W-1:0] expected_length;
  logic length_ok;
  logic [2*CELL_BITS-1:0] pair;
  logic [CELL_BITS-1:0] shifted;
  logic last_part;

  // Locate the record in the window. Records start at word 10, after the
  // 40 header bytes.
  assign start_word = WORD_W'(10) + WORD_W'(position[10:2]);
  assign target_index = start_word[WORD_W-1:3] + INDEX_W'(part);
  assign shift = start_word[2:0];
  assign at_target = window_valid && (window_index == target_index);
  assign pair = {window_high, window_low};
  assign shifted = CELL_BITS'(pair >> (32 * shift));
  assign word0 = shifted[31:0];
  assign word1 = shifted[63:32];
  assign length_byte = word0[7:0];
  assign remaining = record_bytes_total - position;

  // Read the container header
  assign header_version_word = window_low[6*32+:32];
  assign header_length_word = window_low[7*32+:32];
  assign field_bytes = {header_length_word[2:0], header_length_word[15:8]};
  assign expected_length = FRAME_LEN_W'(field_bytes) + FRAME_LEN_W'(CONTAINER_PREFIX_BYTES + CONTAINER_HEADER_BYTES);

  // Check the length, allowing a container padded to 60 bytes
  assign length_ok = (header_length_word[7:3] == '0) && (field_bytes <= 11'(CONTAINER_MAX_RECORD_BYTES)) &&
                     (field_bytes[1:0] == 2'd0) &&
                     ((frame_length == expected_length) ||
                      ((frame_length == FRAME_LEN_W'(MIN_FRAME_BYTES)) && (expected_length < FRAME_LEN_W'(MIN_FRAME_BYTES))));

  // Find the last cell of the record
  assign last_part = (RECORD_LEN_W'({part, 5'd0}) + RECORD_LEN_W'(32)) >= ((part == 2'd0) ? RECORD_LEN_W'(length_byte) : length_held);

  // Advance the window up to the record
  always_comb begin
    advance = 1'b0;
    if (window_valid && (window_index < target_index)) begin
      advance = (state == WALK_CHECK) || (state == WALK_EMIT);
    end
  end

  // Walk the records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WALK_IDLE;
      check_done <= 1'b0;
      emit_done <= 1'b0;
      record_valid <= 1'b0;
      check_reason <= DROP_NONE;
      position <= '0;
      found <= '0;
      part <= '0;
    end else begin
      check_done <= 1'b0;
      emit_done <= 1'b0;
      if (record_valid && record_ready) begin
        record_valid <= 1'b0;
      end

      unique case (state)
        WALK_IDLE: begin
          position <= '0;
          found <= '0;
          part <= '0;
          if (start_check) begin
            state <= WALK_HEADER;
          end else if (start_emit) begin
            state <= WALK_EMIT;
          end
        end

        // Version first, then the record bytes field
        WALK_HEADER: begin
          if (window_valid && (window_index == '0)) begin
            record_bytes_total <= field_bytes;
            count <= header_version_word[31:24];
            container_time <= {swap32(window_high[0+:32]), swap32(window_high[32+:32])};
            if (header_version_word[7:0] != CONTAINER_VERSION) begin
              check_reason <= DROP_BAD_VERSION;
              check_done <= 1'b1;
              state <= WALK_IDLE;
            end else if (!length_ok) begin
              check_reason <= DROP_BAD_LENGTH;
              check_done <= 1'b1;
              state <= WALK_IDLE;
            end else if (field_bytes == '0) begin
              check_reason <= (header_version_word[31:24] == '0) ? DROP_NONE : DROP_BAD_COUNT;
              check_done <= 1'b1;
              state <= WALK_IDLE;
            end else begin
              state <= WALK_CHECK;
            end
          end
        end

        // Stop at the first faulty record, truncation before DLC
        WALK_CHECK: begin
          if (at_target) begin
            if (11'(length_byte) > remaining) begin
              check_reason <= DROP_TRUNCATED;
              check_done <= 1'b1;
              state <= WALK_IDLE;
            end else if (RECORD_LEN_W'(length_byte) != record_bytes(word0[23:20], word0[11]) || length_byte[7]) begin
              check_reason <= DROP_BAD_DLC;
              check_done <= 1'b1;
              state <= WALK_IDLE;
            end else if (11'(length_byte) == remaining) begin
              check_reason <= (found + 8'd1 == count) ? DROP_NONE : DROP_BAD_COUNT;
              check_done <= 1'b1;
              state <= WALK_IDLE;
            end else begin
              position <= position + 11'(length_byte);
              found <= found + 8'd1;
            end
          end
        end

        // Lay each record out from byte 0 of its own cells
        WALK_EMIT: begin
          if (position == record_bytes_total) begin
            state <= WALK_EMIT_END;
          end else if (at_target && !record_valid) begin
            record_cells[part*CELL_BITS+:CELL_BITS] <= shifted;
            if (part == 2'd0) begin
              length_held <= RECORD_LEN_W'(length_byte);
              record_header.id <= CAN_ID_W'(swap32(word1));
              record_header.ide <= word0[12];
              record_header.fdf <= word0[11];
              record_header.brs <= word0[10];
              record_header.esi <= word0[9];
              record_header.dlc <= word0[23:20];
              record_length <= RECORD_LEN_W'(length_byte);
            end
            if (last_part) begin
              record_valid <= 1'b1;
              part <= '0;
              position <= position + 11'((part == 2'd0) ? RECORD_LEN_W'(length_byte) : length_held);
            end else begin
              part <= part + 2'd1;
            end
          end
        end

        WALK_EMIT_END: begin
          if (!record_valid) begin
            emit_done <= 1'b1;
            state <= WALK_IDLE;
          end
        end

        default: state <= WALK_IDLE;
      endcase
    end
  end

  // Unused fields
  logic unused_bits;
  assign unused_bits = ^{word0[31:24], word0[19:13], word0[8], header_version_word[23:8], header_length_word[31:16]};

endmodule
