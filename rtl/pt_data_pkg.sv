// Data array package

package pt_data_pkg;

  import pt_pkg::*;

  // SECDED code
  localparam int unsigned ECC_DATA_W = 64;
  localparam int unsigned ECC_CHECK_W = 8;
  localparam int unsigned ECC_WEIGHT3_COLUMNS = 56;

  typedef logic [ECC_DATA_W-1:0] ecc_data_t;
  typedef logic [ECC_CHECK_W-1:0] ecc_check_t;

  // Bank rows
  localparam int unsigned ROW_WORDS = WORDS_PER_LINE / 2;
  localparam int unsigned ROW_DATA_W = ROW_WORDS * ECC_DATA_W;
  localparam int unsigned ROW_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned ROW_BASE_W = ROW_ADDR_W - 1;
  localparam int unsigned WORD_BYTES = ECC_DATA_W / 8;
  localparam int unsigned ROW_BYTES = ROW_DATA_W / 8;

  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef logic [ROW_BASE_W-1:0] row_base_t;
  typedef logic [BANK_ROW_W-1:0] row_t;
  typedef logic [ROW_WORDS-1:0] row_flags_t;
  typedef logic [BANK_W-1:0] bank_t;

  // Decode lanes: row 0 of a command, then its row 1 a cycle later
  localparam int unsigned LANES = 2;

  // Bank accesses in one cycle: new command, its second row, two RMW write-backs
  localparam int unsigned NUM_ACCESS = 4;
  localparam int unsigned SRC_ROW0 = 0;
  localparam int unsigned SRC_ROW1 = 1;
  localparam int unsigned SRC_MERGE0 = 2;
  localparam int unsigned SRC_MERGE1 = 3;

  typedef struct packed {
    logic      valid;
    logic      write;
    bank_t     bank;
    row_addr_t row;
    row_t      wdata;
  } bank_access_t;

  // Command as it moves down the access pipeline
  typedef struct packed {
    dop_kind_e        kind;
    bank_t            bank;
    row_base_t        row_base;
    line_addr_t       addr;
    ddst_e            dst;
    port_t            port;
    logic [ROB_W-1:0] slot;
    logic             dirty;
    logic             writeback;
  } data_cmd_t;

  // Write data of a whole line and of one row
  typedef struct packed {
    line_mask_t  wmask;
    word_flags_t poison;
    line_data_t  wdata;
  } line_write_t;

  typedef struct packed {
    logic [ROW_BYTES-1:0] wmask;
    row_flags_t           poison;
    half_data_t           wdata;
  } row_write_t;

  // Corrected row, with the syndrome of every word for the error log
  typedef ecc_check_t [ROW_WORDS-1:0] row_syndrome_t;

  typedef struct packed {
    row_flags_t    poison;
    row_flags_t    corrected;
    row_syndrome_t syndrome;
    half_data_t    data;
  } row_decoded_t;

  // Words counted in one row, 0 to ROW_WORDS
  localparam int unsigned ROW_COUNT_W = $clog2(ROW_WORDS + 1);
  typedef logic [ROW_COUNT_W-1:0] row_count_t;

  // Row bits that error injection can flip
  typedef logic [BANK_ROW_W-1:0] row_flip_t;

  function automatic row_flip_t inj_flip(input logic [8:0] bit_a, input logic [8:0] bit_b,
                                         input logic two_bits);
    row_flip_t flip;
    flip = '0;
    for (int unsigned i = 0; i < BANK_ROW_W; i++) begin
      if (int'(bit_a) == i) flip[i] = 1'b1;
      if (two_bits && (int'(bit_b) == i)) flip[i] = 1'b1;
    end
    return flip;
  endfunction

  // One half of a line write
  function automatic row_write_t row_write(input line_write_t line, input logic half);
    row_write_t row;
    row.wmask  = line.wmask[half*ROW_BYTES+:ROW_BYTES];
    row.poison = line.poison[half*ROW_WORDS+:ROW_WORDS];
    row.wdata  = line.wdata[half*ROW_DATA_W+:ROW_DATA_W];
    return row;
  endfunction

  // Column of the parity-check matrix for code bit i (data bits 0 to 63, then check bits).
  // Data columns are the 56 weight-3 bytes in ascending order followed by the eight
  // rotations of 8'h1F, which gives every check bit exactly 26 data inputs.
  function automatic ecc_check_t ecc_column(input int unsigned bit_index);
    int unsigned count;
    ecc_check_t  column;
    count  = 0;
    column = '0;
    if (bit_index >= ECC_DATA_W) begin
      column = ecc_check_t'(1) << (bit_index - ECC_DATA_W);
    end else if (bit_index >= ECC_WEIGHT3_COLUMNS) begin
      column = ecc_check_t'((16'h1F1F << (bit_index - ECC_WEIGHT3_COLUMNS)) >> ECC_CHECK_W);
    end else begin
      for (int unsigned value = 0; value < (1 << ECC_CHECK_W); value++) begin
        if ($countones(value) == 3) begin
          if (count == bit_index) column = ecc_check_t'(value);
          count++;
        end
      end
    end
    return column;
  endfunction

  // Parity-check matrix by rows: the data bits that feed each check bit
  typedef logic [ECC_CHECK_W-1:0][ECC_DATA_W-1:0] ecc_matrix_t;

  function automatic ecc_matrix_t ecc_matrix();
    ecc_matrix_t matrix;
    ecc_check_t  column;
    for (int unsigned i = 0; i < ECC_DATA_W; i++) begin
      column = ecc_column(i);
      for (int unsigned j = 0; j < ECC_CHECK_W; j++) begin
        matrix[j][i] = column[j];
      end
    end
    return matrix;
  endfunction

  localparam ecc_matrix_t ECC_MATRIX = ecc_matrix();

endpackage
