typedef enum int {
  CellsNormal,
  CellsClean,
  CellsErased
} cells_e;

class tvn_tb_page;
  int die;
  int page_addr;
  int cw_index;
  int page_type;
  cells_e cells;
  real sigma;
  real retention;
  real disturb;
  bits_t info;
  bits_t codeword;
  real threshold[];
endclass

class tvn_tb_nand;
  int n;
  int k;
  real spacing = 64.0;
  tvn_tb_rng rng;
  tvn_tb_page pages[longint];

  function new(int z, longint unsigned seed);
    n   = 72 * z;
    k   = 64 * z;
    rng = new(seed);
  endfunction

  // sigma that gives the raw bit error rate at nominal levels on an unshifted page
  function real sigma_for(int page_type, real raw_ber);
    real target;
    target = raw_ber / crossing_factor(page_type);
    if (target >= 0.5) target = 0.49;
    return (spacing / 2.0) / q_inverse(target);
  endfunction

  // the error rate per unit tail probability, with page bits equally likely and the state
  // drawn evenly among those that carry the bit
  function real crossing_factor(int page_type);
    int pairs [2];
    int states[2];
    int value;
    pairs  = '{0, 0};
    states = '{0, 0};
    for (int s = 0; s < state_count(page_type); s++) begin
      value = bit_of_state(page_type, s);
      states[value]++;
      if (s > 0 && bit_of_state(page_type, s - 1) != value) pairs[value]++;
      if (s + 1 < state_count(page_type) && bit_of_state(page_type, s + 1) != value) pairs[value]++;
    end
    return 0.5 * (real'(pairs[0]) / real'(states[0]) + real'(pairs[1]) / real'(states[1]));
  endfunction

  // retention moves every state down and read disturb moves the erased state up
  function real state_mean(int state, tvn_tb_page page);
    return real'(state) * spacing - page.retention + (state == 0 ? page.disturb : 0.0);
  endfunction

  function tvn_tb_page write_page(int die, int page_addr, int cw_index, int page_type,
                                  cells_e cells, real raw_ber, real retention = 0.0,
                                  real disturb = 0.0, int unsigned data_seed = 0);
    tvn_tb_page page;
    int states;
    int state;
    page = new();
    page.die = die;
    page.page_addr = page_addr;
    page.cw_index = cw_index;
    page.page_type = page_type;
    page.cells = cells;
    page.retention = retention;
    page.disturb = disturb;
    page.sigma = (cells == CellsNormal) ? sigma_for(page_type, raw_ber) : 0.0;
    model_make_codeword(die, page_addr, cw_index, data_seed, n, k, page.info, page.codeword);
    states = state_count(page_type);
    page.threshold = new[n];

    // the other pages of the wordline carry random bits
    for (int i = 0; i < n; i++) begin
      if (cells == CellsErased) state = 0;
      else state = state_with_bit(page_type, int'(page.codeword[i]), int'(rng.below(states)));
      page.threshold[i] = state_mean(state, page) + page.sigma * rng.gauss();
    end

    pages[page_key(die, page_addr, cw_index)] = page;
    return page;
  endfunction

  function bit exists(int die, int page_addr, int cw_index);
    return pages.exists(page_key(die, page_addr, cw_index));
  endfunction

  function tvn_tb_page lookup(int die, int page_addr, int cw_index);
    return pages[page_key(die, page_addr, cw_index)];
  endfunction

  // a read senses the page levels of the addressed page type at their offsets
  function bits_t read(tvn_tb_page page, int page_type, int offsets[ReadLevelCount]);
    bits_t bits;
    int levels[$];
    real position[$];
    int crossed;
    if (page.threshold.size() == 0) return page.codeword;
    levels = page_levels(page_type);
    foreach (levels[i])
    position.push_back((real'(levels[i]) - 0.5) * spacing + real'(offsets[levels[i]-1]));
    bits = new[n];
    for (int i = 0; i < n; i++) begin
      crossed = 0;
      foreach (position[j]) if (page.threshold[i] > position[j]) crossed++;
      bits[i] = byte'(1 ^ (crossed & 1));
    end
    return bits;
  endfunction

  function int errors(tvn_tb_page page, bits_t bits);
    int count;
    count = 0;
    for (int i = 0; i < n; i++) if (bits[i] != page.codeword[i]) count++;
    return count;
  endfunction
endclass
