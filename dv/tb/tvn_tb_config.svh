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

  // rebuild registers, the descriptors as the block holds them after every accepted write
  int unsigned rebuild_config;
  int unsigned page_bits;
  int unsigned stripe_members[StripeCount];
  int unsigned stripe_writes[StripeCount];
  int unsigned stripe_member[StripeCount][StripeMembersMax];
  longint stripe_write_cycle[StripeCount];

  function new(int z);
    this.z = z;
    n = 72 * z;
    k = 64 * z;
    guard = k / 128 + 64;
    foreach (stripe_member[d, m]) stripe_member[d][m] = 0;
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
    rebuild_config = 32'h400;
    page_bits = 0;
    foreach (stripe_members[d]) begin
      stripe_members[d] = 0;
      stripe_writes[d] = 0;
      stripe_write_cycle[d] = -1;
    end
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

  function bit rebuild_enabled();
    return rebuild_config[0];
  endfunction

  // R of a peer, the smaller of PEER_RETRIES and RETRY_ENTRIES of the page type
  function int peer_retry_count(int page_type);
    int retries;
    retries = clamp(int'((rebuild_config >> 8) & 4'hF), 0, 8);
    return retries < retry_count(page_type) ? retries : retry_count(page_type);
  endfunction

  function int page_shift();
    return clamp(int'(page_bits & 5'h1F), 0, 24);
  endfunction

  function int page_mask();
    return int'((25'd1 << page_shift()) - 1);
  endfunction

  function bit stripe_valid(int d);
    return stripe_members[d] >= 2 && stripe_members[d] <= StripeMembersMax;
  endfunction

  function int member_die(int d, int m);
    return int'((stripe_member[d][m] >> 24) & 5'h1F);
  endfunction

  function int member_block(int d, int m);
    return int'(stripe_member[d][m] & 24'hFF_FFFF);
  endfunction

  function int member_page(int d, int m, int page_addr);
    return (member_block(d, m) & ~page_mask() & 24'hFF_FFFF) | (page_addr & page_mask());
  endfunction

  function bit member_lost(int d, int m, int die, int page_addr);
    return member_die(d, m) == die &&
        (member_block(d, m) & ~page_mask()) == (page_addr & ~page_mask() & 24'hFF_FFFF);
  endfunction

  function void advance_writes(int d, longint cycle);
    stripe_writes[d] = (stripe_writes[d] + 1) & 24'hFF_FFFF;
    stripe_write_cycle[d] = cycle;
  endfunction

  // an APB write the block accepted, applied to the rebuild registers
  function void apb_written(int addr, int unsigned value, longint cycle);
    int word;
    int d;
    word = addr & 'h1FFC;
    if (word == 'h068) rebuild_config = value & 32'hF01;
    else if (word == 'h06C) begin
      page_bits = value & 32'h1F;
      for (d = 0; d < StripeCount; d++) advance_writes(d, cycle);
    end else if (word >= 'h0C0 && word < 'h0C0 + 4 * StripeCount) begin
      d = (word - 'h0C0) / 4;
      stripe_members[d] = value & 32'h3F;
      advance_writes(d, cycle);
    end else if (word >= 'h1000 && word < 'h1000 + 'h80 * StripeCount) begin
      d = (word - 'h1000) / 'h80;
      stripe_member[d][((word-'h1000)%'h80)/4] = value & 32'h1FFF_FFFF;
      advance_writes(d, cycle);
    end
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
