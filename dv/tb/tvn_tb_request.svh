typedef enum int {
  AttemptFault,
  AttemptBadLength,
  AttemptErased,
  AttemptBypass,
  AttemptDecoded,
  AttemptDecodeFail,
  AttemptCrcFail,
  AttemptSwept,
  AttemptMerged
} attempt_e;

class tvn_tb_attempt;
  attempt_e kind;
  int iterations;
  int corrected;
  int zero_count;
  int syndrome_weight;
  int raw_errors;
  int ones_count;
  bit bit_flip;
  bit solved;
  bit bf_ran;
  int bf_passes;
  bit ms_ran;
  int ms_iterations;
  int depth;
  int tier;
  int tier_index;
  longint trigger_cycle = -1;
  bit miscorrection_counted;
  bits_t data;

  function bit success();
    return kind == AttemptBypass || kind == AttemptDecoded;
  endfunction

  function bit terminal();
    return success() || kind == AttemptErased;
  endfunction
endclass

typedef class tvn_tb_request;
typedef class tvn_tb_peer;

class tvn_tb_read;
  int read_id;
  int die;
  int page_addr;
  int cw_index;
  int page_type;
  int offsets[ReadLevelCount];
  tvn_tb_request request;
  int index;
  int tier;
  int tier_index;
  bit discarded;
  longint present_cycle;
  longint issue_cycle;
  longint ready_cycle;
  longint last_cycle = -1;
  bit fault;
  int length_delta;
  bit hold;
  bit sent;
  tvn_tb_attempt attempt;
  // the peer a read of a rebuild is for, null for a request's own reads
  tvn_tb_peer peer;
endclass

typedef enum int {
  RebuildPending,
  RebuildOk,
  RebuildPeerErased,
  RebuildPeerFailed,
  RebuildMismatch,
  RebuildCrcFail
} rebuild_result_e;

// a member other than the lost one, seen through a request for its own page
class tvn_tb_peer;
  int member;
  tvn_tb_request view;
  tvn_tb_read reads[$];
  bit passed;
  bit failed;
  bits_t info;
endclass

class tvn_tb_rebuild;
  int descriptor;
  int members;
  int retries;
  int lost[$];
  tvn_tb_peer peers[$];
  int first_reads;
  bit entry_mismatch;
  rebuild_result_e result = RebuildPending;
  longint end_cycle = -1;
  bits_t word;

  function bit ended();
    return result != RebuildPending;
  endfunction

  function bit peer_failed();
    foreach (peers[p]) if (peers[p].failed) return 1;
    return 0;
  endfunction
endclass

class tvn_tb_request;
  int serial;
  int tag;
  int die;
  int page_addr;
  int cw_index;
  int page_type;
  int wl_group;
  int retry_budget;
  int budget_code;
  tvn_tb_page page;
  longint accept_cycle = -1;
  longint stall_at_accept;
  longint cancel_cycle = -1;
  int beats_at_cancel;
  tvn_tb_read reads[$];
  bits_t data;
  int beats;
  longint first_beat_cycle = -1;
  bit loose;
  bit done;
  int status;
  int tier;
  int iterations;
  int reads_used;
  int corrected;
  longint complete_cycle;

  // reference ladder
  int tier_now;
  int tier_index;
  int tier_size;
  bit tier_failed;
  int leftover;
  int centre[PageLevelsMax];
  int valley[PageLevelsMax];
  bit valley_valid;
  int soft_centre[PageLevelsMax];
  int ones[PageLevelsMax][SweepStepsMax];
  int weight[PageLevelsMax][SweepStepsMax];
  int figures;
  byte counts[];
  int merged;
  tvn_tb_attempt outcome;
  tvn_tb_read outcome_read;
  int outcome_tier;
  int delivered[PageLevelsMax];
  tvn_tb_attempt decodes[$];
  bit stats_counted;

  // parity rebuild
  bit stripe_enable;
  int stripe_index;
  int stripe_sample = -1;
  bit stripe_raced;
  bit rebuild_allowed;
  tvn_tb_rebuild rebuild;
  tvn_tb_read peer_reads[$];

  function bit [127:0] command();
    bit [127:0] beat;
    beat = '0;
    beat[7:0] = 8'h01;
    beat[12:8] = 5'(tag);
    beat[20:16] = 5'(die);
    beat[26:24] = 3'(page_type);
    beat[30:28] = 3'(wl_group);
    beat[55:32] = 24'(page_addr);
    beat[65:64] = 2'(cw_index);
    beat[77:72] = 6'(retry_budget);
    beat[95:80] = 16'(budget_code);
    beat[96] = stripe_enable;
    beat[103:100] = 4'(stripe_index);
    return beat;
  endfunction

  function string name();
    return $sformatf("request %0d (tag %0d die %0d page 0x%0h cw %0d)", serial, tag, die, page_addr,
                     cw_index);
  endfunction
endclass

function automatic bit [127:0] cancel_command(int tag);
  bit [127:0] beat;
  beat = '0;
  beat[7:0] = 8'h02;
  beat[12:8] = 5'(tag);
  return beat;
endfunction
