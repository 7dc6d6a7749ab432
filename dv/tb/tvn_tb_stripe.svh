// one stripe as firmware places it: a page of each member at the same page of its block,
// and the parity member holding the XOR of the other members' user bits
class tvn_tb_stripe;
  int descriptor;
  int count;
  int page_bits;
  int offset;
  int page_type;
  int cw_index;
  int parity_member;
  int die[$];
  int block[$];
  real raw_ber[$];
  real retention[$];
  cells_e cells[$];
  tvn_tb_write writes[$];

  function int mask();
    int shift;
    shift = page_bits > 24 ? 24 : page_bits;
    return int'((25'd1 << shift) - 1);
  endfunction

  function int page_addr(int member);
    return (block[member] & ~mask() & 24'hFF_FFFF) | (offset & mask());
  endfunction

  function int unsigned member_word(int member);
    return {3'd0, 5'(die[member]), 24'(block[member])};
  endfunction

  function bits_t info(int member);
    return writes[member].info;
  endfunction

  function string name();
    return $sformatf("stripe of descriptor %0d (%0d members, page type %0d, cw %0d)", descriptor,
                     count, page_type, cw_index);
  endfunction
endclass
