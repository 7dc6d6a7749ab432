class tvn_tb_config;
  int z;
  int n;
  int k;
  int guard;
  int unsigned erased_threshold;
  int unsigned ms_config;
  int unsigned iter_limits;
  int unsigned retry_entries;
  int unsigned irq_enable;
  int unsigned soft_steps;
  int unsigned sweep_config;
  int unsigned bf_config;
  int unsigned retry_table[PageTypeCount][8];
  int unsigned llr_table[PageTypeCount][8][3];

  function new(int z);
    this.z = z;
    n = 72 * z;
    k = 64 * z;
    guard = k / 128 + 64;
    reset();
  endfunction

  function void reset();
    int offset;
    erased_threshold = 32'h100;
    ms_config = 32'h3;
    iter_limits = 32'h141410;
    retry_entries = 32'h4444444;
    irq_enable = 0;
    soft_steps = 32'h404;
    sweep_config = 32'h200409;
    bf_config = 32'h8;
    for (int p = 0; p < PageTypeCount; p++) begin
      for (int e = 0; e < 8; e++) begin
        offset = ((e / 2) + 1) * 4 * ((e % 2 == 0) ? -1 : 1);
        retry_table[p][e] = {4{8'(offset)}};
      end
      for (int w = 0; w < 8; w++) begin
        llr_table[p][w][0] = 32'h000000C4;
        llr_table[p][w][1] = 32'h0000AE26;
        llr_table[p][w][2] = 32'hADEF1236;
      end
    end
  endfunction

  function int retry_count(int page_type);
    int value;
    value = int'((retry_entries >> (4 * page_type)) & 4'hF);
    return value > 8 ? 8 : value;
  endfunction

  function int iter_limit(int depth);
    int value;
    value = int'((iter_limits >> (8 * depth)) & 6'h3F);
    if (value < 1) value = 1;
    if (value > 20) value = 20;
    return value;
  endfunction

  function int clamp(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function int soft_step(int depth);
    return int'((soft_steps >> (depth == DepthSoft3 ? 8 : 0)) & 4'hF);
  endfunction

  function int sweep_steps();
    return clamp(int'(sweep_config & 4'hF), 2, 15);
  endfunction

  function int sweep_step();
    return int'((sweep_config >> 8) & 4'hF);
  endfunction

  function int sweep_margin();
    return int'((sweep_config >> 16) & 16'hFFFF);
  endfunction

  function int bf_pass_cap();
    return clamp(int'(bf_config & 4'hF), 1, 8);
  endfunction

  function int beta();
    return int'(ms_config & 3);
  endfunction

  function int llr(int page_type, int wl_group, int depth, int value);
    int nibble;
    nibble = int'((llr_table[page_type][wl_group][depth] >> (4 * value)) & 4'hF);
    if (nibble >= 8) nibble -= 16;
    return nibble == -8 ? -7 : nibble;
  endfunction

  // offsets a table retry must send, zero outside the page levels
  function void retry_offsets(int page_type, int entry, output int offsets[ReadLevelCount]);
    int levels[$];
    levels = page_levels(page_type);
    foreach (offsets[i]) offsets[i] = 0;
    foreach (levels[i])
    offsets[levels[i]-1] = int'($signed(8'(retry_table[page_type][entry] >> (8 * i))));
  endfunction

  function longint budget_cycles(int code);
    return 64 * (longint'(code) + 1);
  endfunction

  function longint fire_delay(int code);
    longint budget;
    budget = budget_cycles(code);
    return budget <= guard ? 0 : budget - guard;
  endfunction
endclass
