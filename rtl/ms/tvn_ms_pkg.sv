package tvn_ms_pkg;
  import tvn_pkg::*;
  import tvn_ms_schedule_pkg::*;

  localparam int unsigned Columns = tvn_code_pkg::BaseCols;
  localparam int unsigned InfoColumns = tvn_code_pkg::InfoCols;
  localparam int unsigned Rows = tvn_code_pkg::BaseRows;
  localparam int unsigned ColumnWidth = $clog2(Columns);
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned MagWidth = AppWidth - 1;
  localparam int unsigned AppMaxValue = (1 << (AppWidth - 1)) - 1;

  // channel LLRs enter the APP domain times four, so the offset has quarter steps
  localparam int unsigned LlrShift = 2;
  localparam int unsigned QWidth = AppWidth + 1;
  localparam int unsigned QBanks = 3;
  localparam int unsigned RunWidth = $clog2(Rows + 1);

  // Control registers that fan out across the lanes are kept in copies, one per group of
  // lanes, so that no copy drives much more than 64 loads at Z = 512. Macro inputs have a
  // copy per group of tiles.
  localparam int unsigned LanesPerCopy = 4;
  localparam int unsigned LanesPerPositionCopy = 16;
  localparam int unsigned LanesPerRunCopy = 2;
  localparam int unsigned LanesPerShiftCopy = 8;
  localparam int unsigned TilesPerCopy = 8;
  localparam int unsigned BitsPerHeadCopy = 32;

  // A register that feeds lane copies is itself copied, each copy serving at most this
  // many of them.
  localparam int unsigned CopiesPerSource = 32;

  // cycles from the APP read of a block to its APP and edge-sign write
  localparam int unsigned QReadToAppWrite = 4;
  localparam int unsigned WriteLag = PhaseTwoDelay + QReadToAppWrite;

  typedef struct packed {
    logic [PositionWidth-1:0] position;
    logic [MsgMagWidth-1:0]   mag2;
    logic [MsgMagWidth-1:0]   mag1;
  } min_word_t;

  localparam int unsigned MinWordWidth = $bits(min_word_t);

  typedef struct packed {
    logic old_sign;
    logic signed [AppWidth-1:0] value;
  } q_word_t;

  // block in flight through the core
  typedef struct packed {
    logic valid;
    logic slot;
    logic fresh;
    logic first;
    logic last;
    logic [1:0] q_bank;
    logic parity;
    logic [RowWidth-1:0] row;
    logic [ColumnWidth-1:0] col;
    logic [PositionWidth-1:0] position;
    logic [ShiftWidth-1:0] shift;
    logic [EdgeAddrWidth-1:0] edge_addr;
  } block_t;

  typedef enum logic [2:0] {
    SlotFree = 3'd0,
    SlotLoading = 3'd1,
    SlotDiscarding = 3'd2,
    SlotDecoding = 3'd3,
    SlotFinishing = 3'd4
  } slot_state_e;

  function automatic logic signed [AppWidth-1:0] saturate(input logic signed [AppWidth:0] value);
    logic signed [AppWidth:0] limit;
    limit = $signed((AppWidth + 1)'(AppMaxValue));
    if (value > limit) begin
      return limit[AppWidth-1:0];
    end else if (value < -limit) begin
      return -limit[AppWidth-1:0];
    end
    return value[AppWidth-1:0];
  endfunction

  function automatic logic [MagWidth-1:0] magnitude_of(input logic signed [AppWidth-1:0] value);
    return value[AppWidth-1] ? MagWidth'(-value) : MagWidth'(value);
  endfunction

  function automatic logic [MsgMagWidth-1:0] offset_magnitude(
      input logic [MagWidth-1:0] magnitude, input logic [OffsetBetaWidth-1:0] beta);
    logic [MagWidth-1:0] reduced;
    if (magnitude <= MagWidth'(beta)) begin
      return '0;
    end
    reduced = magnitude - MagWidth'(beta);
    return reduced > MagWidth'((1 << MsgMagWidth) - 1) ? '1 : reduced[MsgMagWidth-1:0];
  endfunction

  function automatic logic signed [MsgMagWidth:0] signed_message(
      input logic negative, input logic [MsgMagWidth-1:0] magnitude);
    return negative ? -$signed({1'b0, magnitude}) : $signed({1'b0, magnitude});
  endfunction

endpackage
