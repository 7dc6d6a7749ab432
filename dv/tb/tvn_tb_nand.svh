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
  int state[];
  real threshold[];
endclass

// threshold voltages are in DAC steps, the unit of a read offset
class tvn_tb_nand;
  int n;
  int k;
  real spacing = 64.0;
  real erased_width = 1.25;
  tvn_tb_rng rng;
  tvn_tb_page pages[longint];

  function new(int z, longint unsigned seed);
    n   = 72 * z;
    k   = 64 * z;
    rng = new(seed);
  endfunction

  function real state_sigma(int state, real sigma);
    return state == 0 ? sigma * erased_width : sigma;
  endfunction

  // retention pulls every programmed state down in proportion to its height, and read
  // disturb pushes the erased state up, and the next two states by half and a quarter
  function real state_mean(int state, tvn_tb_page page);
    real mean;
    mean = real'(state) * spacing;
    mean -= page.retention * real'(state) / real'(state_count(page.page_type) - 1);
    if (state < 3) mean += page.disturb / real'(1 << state);
    return mean;
  endfunction

  function real level_position(int level);
    return (real'(level) - 0.5) * spacing;
  endfunction

  // raw bit error rate of a read at nominal levels, counting the nearest page level on
  // each side of every state
  function real nominal_ber(int page_type, real sigma);
    int states;
    int levels[$];
    real total;
    real mean;
    states = state_count(page_type);
    levels = page_levels(page_type);
    total  = 0.0;
    for (int s = 0; s < states; s++) begin
      mean = real'(s) * spacing;
      foreach (levels[i]) begin
        if (levels[i] <= s && (i + 1 == levels.size() || levels[i+1] > s))
          total += q_function((mean - level_position(levels[i])) / state_sigma(s, sigma));
        if (levels[i] > s && (i == 0 || levels[i-1] <= s))
          total += q_function((level_position(levels[i]) - mean) / state_sigma(s, sigma));
      end
    end
    return total / real'(states);
  endfunction

  function real sigma_for(int page_type, real raw_ber);
    real low;
    real high;
    real middle;
    low  = 0.01;
    high = spacing;
    repeat (60) begin
      middle = (low + high) / 2.0;
      if (nominal_ber(page_type, middle) > raw_ber) high = middle;
      else low = middle;
    end
    return middle;
  endfunction

  function tvn_tb_page write_page(int die, int page_addr, int cw_index, int page_type,
                                  cells_e cells, real raw_ber, real retention = 0.0,
                                  real disturb = 0.0, int unsigned data_seed = 0);
    bits_t info;
    bits_t codeword;
    model_make_codeword(die, page_addr, cw_index, data_seed, n, k, info, codeword);
    return program_page(die, page_addr, cw_index, page_type, codeword, info, cells, raw_ber,
                        retention, disturb);
  endfunction

  // a programmed page keeps the codeword that came on the program data port and the
  // information bits of the write packet, user data then CRC
  function tvn_tb_page program_page(
      int die, int page_addr, int cw_index, int page_type, bits_t codeword, bits_t info,
      cells_e cells = CellsNormal, real raw_ber = 1.0e-3, real retention = 0.0, real disturb = 0.0);
    tvn_tb_page page;
    page = new();
    page.die = die;
    page.page_addr = page_addr;
    page.cw_index = cw_index;
    page.page_type = page_type;
    page.cells = cells;
    page.retention = retention;
    page.disturb = disturb;
    page.sigma = (cells == CellsNormal) ? sigma_for(page_type, raw_ber) : 0.0;
    page.codeword = codeword;
    page.info = info;
    store_cells(page);
    return page;
  endfunction

  function void store_cells(tvn_tb_page page);
    int states;
    states = state_count(page.page_type);
    page.state = new[n];
    page.threshold = new[n];

    // the other pages of the wordline carry random bits
    for (int i = 0; i < n; i++) begin
      if (page.cells == CellsErased) page.state[i] = 0;
      else
        page.state[i] = state_with_bit(
            page.page_type, int'(page.codeword[i]), int'(rng.below(states))
        );
      page.threshold[i] = state_mean(page.state[i], page) +
          state_sigma(page.state[i], page.sigma) * rng.gauss();
    end

    pages[page_key(page.die, page.page_addr, page.cw_index)] = page;
  endfunction

  // charge lost after programming, drawn again for every cell of the page
  function void age(tvn_tb_page page, real retention);
    page.retention = retention;
    store_cells(page);
  endfunction

  // moves cells to the centre of the nearest state that reads the other bit, so every read
  // near the nominal levels gets them wrong
  function void strong_errors(tvn_tb_page page, int count);
    int victim;
    int target;
    for (int c = 0; c < count; c++) begin
      victim   = int'(rng.below(n));
      target = -1;
      for (int distance = 1; target < 0; distance++) begin
        if (page.state[victim] - distance >= 0 &&
            bit_of_state(page.page_type, page.state[victim] - distance) != page.codeword[victim])
          target = page.state[victim] - distance;
        else if (page.state[victim] + distance < state_count(page.page_type) &&
                 bit_of_state(page.page_type, page.state[victim] + distance) != page.codeword[victim])
          target = page.state[victim] + distance;
      end
      page.threshold[victim] = state_mean(target, page);
    end
  endfunction

  // places cells of the two states around a read level at a given threshold
  function void place_cells(tvn_tb_page page, int level, real position, int count);
    int victim;
    int placed;
    placed = 0;
    for (int tries = 0; placed < count && tries < 100 * n; tries++) begin
      victim = int'(rng.below(n));
      if (page.state[victim] != level - 1 && page.state[victim] != level) continue;
      if (page.threshold[victim] != state_mean(page.state[victim], page)) continue;
      page.threshold[victim] = position;
      placed++;
    end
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
    foreach (levels[i]) position.push_back(level_position(levels[i]) + real'(offsets[levels[i]-1]));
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
