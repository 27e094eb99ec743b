// Decoder correction and flip tables

`include "krk_assert.svh"

module krk_decoder_table
  import krk_pkg::*;
  import krk_decoder_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   lookup_valid_i,
    input  logic           [ TABLE_ROW_ADDR_W-1:0] lookup_row_i,
    input  logic           [TABLE_ENTRY_SEL_W-1:0] select_place_i,
    output correction_t                            correction_o,
    output syndrome_t                              flip_o,
    input  table_request_t                         table_i,
    output logic                                   table_ready_o,
    output logic                                   table_done_o,
    output logic           [       REG_DATA_W-1:0] table_rdata_o
);

  localparam correction_t PresentPairs = present_pairs();
  localparam int RowAddrW = TABLE_ROW_ADDR_W;
  localparam int PlaceW = TABLE_ENTRY_SEL_W;

  typedef logic [TABLE_ENTRIES_PER_ROW-1:0][CORRECTION_W-1:0] correction_row_t;
  typedef logic [TABLE_ENTRIES_PER_ROW-1:0][FLIP_SLOT_W-1:0] flip_row_t;

  // Table RAMs, four entries per row
  logic correction_en;
  logic correction_we;
  logic [RowAddrW-1:0] correction_addr;
  correction_row_t correction_wdata;
  correction_row_t correction_rdata;
  logic flip_en;
  logic flip_we;
  logic [RowAddrW-1:0] flip_addr;
  flip_row_t flip_wdata;
  flip_row_t flip_rdata;

  krk_ram_sp #(
      .DEPTH(TABLE_ROWS),
      .WIDTH(CORRECTION_ROW_W)
  ) u_correction (
      .clk_i  (clk_i),
      .en_i   (correction_en),
      .we_i   (correction_we),
      .addr_i (correction_addr),
      .wdata_i(correction_wdata),
      .rdata_o(correction_rdata)
  );

  krk_ram_sp #(
      .DEPTH(TABLE_ROWS),
      .WIDTH(FLIP_ROW_W)
  ) u_flip (
      .clk_i  (clk_i),
      .en_i   (flip_en),
      .we_i   (flip_we),
      .addr_i (flip_addr),
      .wdata_i(flip_wdata),
      .rdata_o(flip_rdata)
  );

  // Select the lookup's entry from the rows
  assign correction_o = correction_rdata[select_place_i] & PresentPairs;
  assign flip_o = flip_rdata[select_place_i][SYNDROME_W-1:0];

  // Host access: take the request, read the row, then answer or write the
  // merged row back
  table_state_e state_d;
  table_state_e state_q;
  table_request_t request_q;
  logic [REG_DATA_W-1:0] hold_d;
  logic [REG_DATA_W-1:0] hold_q;
  logic accept;
  logic needs_row;
  logic [PlaceW-1:0] request_place;
  logic request_correction;
  logic request_flip;
  logic write_back;
  correction_t request_entry;

  assign accept = table_i.valid && state_q == TABLE_IDLE;
  assign needs_row = table_i.word == TABLE_WORD_HIGH || table_i.word == TABLE_WORD_FLIP ||
      (table_i.word == TABLE_WORD_LOW && !table_i.write);

  always_comb begin
    state_d = state_q;
    hold_d  = hold_q;
    unique case (state_q)
      TABLE_IDLE: begin
        if (accept && needs_row) begin
          state_d = TABLE_READ;
        end else if (accept) begin
          state_d = TABLE_ANSWER;
        end
        if (accept && table_i.write && table_i.word == TABLE_WORD_LOW) begin
          hold_d = table_i.wdata;
        end
      end
      TABLE_READ: state_d = TABLE_ANSWER;
      TABLE_ANSWER: state_d = TABLE_IDLE;
      default: state_d = TABLE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TABLE_IDLE;
      hold_q  <= '0;
    end else begin
      state_q <= state_d;
      hold_q  <= hold_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      request_q <= table_i;
    end
  end

  // The held request is known to be valid
  logic unused_request_valid;
  assign unused_request_valid = request_q.valid;

  assign request_place = request_q.entry[PlaceW-1:0];
  assign request_correction = request_q.word == TABLE_WORD_LOW || request_q.word == TABLE_WORD_HIGH;
  assign request_flip = request_q.word == TABLE_WORD_FLIP;
  assign write_back = state_q == TABLE_ANSWER && request_q.write;
  assign request_entry = correction_rdata[request_place] & PresentPairs;

  // Drive the RAMs: the lookup while the host port is idle, else the request
  assign correction_en = lookup_valid_i || (state_q == TABLE_READ && request_correction) ||
      (write_back && request_q.word == TABLE_WORD_HIGH);
  assign correction_we = write_back && request_q.word == TABLE_WORD_HIGH;
  assign flip_en = lookup_valid_i || (state_q == TABLE_READ && request_flip) ||
      (write_back && request_flip);
  assign flip_we = write_back && request_flip;

  always_comb begin
    correction_addr = request_q.entry[SYNDROME_W-1:PlaceW];
    flip_addr = request_q.entry[SYNDROME_W-1:PlaceW];
    if (state_q == TABLE_IDLE) begin
      correction_addr = lookup_row_i;
      flip_addr = lookup_row_i;
    end
  end

  // Merge the written entry into the row read the cycle before
  always_comb begin
    correction_wdata = correction_rdata;
    correction_wdata[request_place] = {request_q.wdata, hold_q};
    flip_wdata = flip_rdata;
    flip_wdata[request_place] = FLIP_SLOT_W'(request_q.wdata[SYNDROME_W-1:0]);
  end

  // Answer
  always_comb begin
    table_rdata_o = '0;
    if (state_q == TABLE_ANSWER && !request_q.write) begin
      unique case (request_q.word)
        TABLE_WORD_LOW: table_rdata_o = request_entry[CORRECTION_HALF_W-1:0];
        TABLE_WORD_HIGH: table_rdata_o = request_entry[CORRECTION_W-1:CORRECTION_HALF_W];
        TABLE_WORD_FLIP: table_rdata_o = REG_DATA_W'(flip_rdata[request_place][SYNDROME_W-1:0]);
        default: table_rdata_o = '0;
      endcase
    end
  end

  // Refuse requests while the reset is held, because the state cannot take
  // them, and accept from the first cycle after its release
  assign table_ready_o = rst_ni && state_q == TABLE_IDLE;
  assign table_done_o  = state_q == TABLE_ANSWER;

  `KRK_ASSERT_KNOWN(table_valid_known, table_i.valid, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(lookup_valid_known, lookup_valid_i, clk_i, rst_ni)
  `KRK_ASSERT(lookup_never_meets_request, lookup_valid_i |-> state_q == TABLE_IDLE, clk_i, rst_ni)
  `KRK_ASSERT(correction_absent_pairs_zero, (correction_o & ~PresentPairs) == '0, clk_i, rst_ni)

`ifndef SYNTHESIS
  // One answer per accepted request, within two cycles
  logic open_q;
  logic [1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      age_q  <= '0;
    end else if (accept) begin
      open_q <= 1'b1;
      age_q  <= '0;
    end else if (table_done_o) begin
      open_q <= 1'b0;
    end else if (open_q) begin
      age_q <= age_q + 1'b1;
    end
  end

  `KRK_ASSERT(ready_when_closed, table_ready_o == !open_q, clk_i, rst_ni)
  `KRK_ASSERT(done_once_per_request, table_done_o |-> open_q, clk_i, rst_ni)
  `KRK_ASSERT(answer_in_time, open_q |-> age_q <= 2'd1, clk_i, rst_ni)
  `KRK_ASSERT(write_answers_zero, table_done_o && request_q.write |-> table_rdata_o == '0, clk_i,
              rst_ni)
`endif

endmodule
