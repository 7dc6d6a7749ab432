package tvn_stats_formal_pkg;
  import tvn_pkg::*;

  localparam int unsigned GroupCount = 5;
  localparam int unsigned GroupSlots = 32;
  localparam int unsigned LowWidth = 10;

  // counter groups of the window, by word address
  localparam int unsigned GroupBase[GroupCount] = '{0, 8, 16, 32, 64};
  localparam int unsigned GroupSize[GroupCount] = '{7, 5, BfPassCapMax + 1, IterCap + 1, DieCount};
endpackage
