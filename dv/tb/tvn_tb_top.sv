module tvn_tb_top;
  import tvn_pkg::*;
  import tvn_model_dpi_pkg::*;
  import tvn_tb_pkg::*;

  parameter int unsigned Z = 64;
  parameter bit EnableBitFlip = 1'b1;
  parameter bit EnableTracker = 1'b1;
  parameter bit EnableStats = 1'b1;

  localparam int N = 72 * Z;
  localparam int K = 64 * Z;
  localparam int BurstBeats = N / 128;
  localparam int OutBeats = K / 128;
  // the interface specification bounds the return of STATUS.IDLE after the last completion
  localparam int IdleBound = 512;

  logic clk;
  logic rst_n;
  logic cmd_tvalid;
  logic cmd_tready;
  logic [127:0] cmd_tdata;
  logic fcmd_valid;
  logic fcmd_ready;
  logic [4:0] fcmd_read_id;
  logic [4:0] fcmd_die;
  logic [23:0] fcmd_page_addr;
  logic [1:0] fcmd_cw_index;
  logic [2:0] fcmd_page_type;
  logic [119:0] fcmd_offsets;
  logic fdata_tvalid;
  logic fdata_tready;
  logic [127:0] fdata_tdata;
  logic [4:0] fdata_tid;
  logic fdata_tlast;
  logic fdata_tuser;
  logic out_tvalid;
  logic out_tready;
  logic [127:0] out_tdata;
  logic [4:0] out_tid;
  logic out_tlast;
  logic cpl_tvalid;
  logic cpl_tready;
  logic [63:0] cpl_tdata;
  logic wr_tvalid;
  logic wr_tready;
  logic [127:0] wr_tdata;
  logic wr_tlast;
  logic prog_tvalid;
  logic prog_tready;
  logic [127:0] prog_tdata;
  logic prog_tlast;
  logic [1:0] prog_tuser;
  logic wcpl_tvalid;
  logic wcpl_tready;
  logic [15:0] wcpl_tdata;
  logic psel;
  logic penable;
  logic pwrite;
  logic [12:0] paddr;
  logic [31:0] pwdata;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  tvn_top #(
      .Z(Z),
      .EnableBitFlip(EnableBitFlip),
      .EnableTracker(EnableTracker),
      .EnableStats(EnableStats)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_tvalid(cmd_tvalid),
      .cmd_tready(cmd_tready),
      .cmd_tdata(cmd_tdata),
      .fcmd_valid(fcmd_valid),
      .fcmd_ready(fcmd_ready),
      .fcmd_read_id(fcmd_read_id),
      .fcmd_die(fcmd_die),
      .fcmd_page_addr(fcmd_page_addr),
      .fcmd_cw_index(fcmd_cw_index),
      .fcmd_page_type(fcmd_page_type),
      .fcmd_offsets(fcmd_offsets),
      .fdata_tvalid(fdata_tvalid),
      .fdata_tready(fdata_tready),
      .fdata_tdata(fdata_tdata),
      .fdata_tid(fdata_tid),
      .fdata_tlast(fdata_tlast),
      .fdata_tuser(fdata_tuser),
      .out_tvalid(out_tvalid),
      .out_tready(out_tready),
      .out_tdata(out_tdata),
      .out_tid(out_tid),
      .out_tlast(out_tlast),
      .cpl_tvalid(cpl_tvalid),
      .cpl_tready(cpl_tready),
      .cpl_tdata(cpl_tdata),
      .wr_tvalid(wr_tvalid),
      .wr_tready(wr_tready),
      .wr_tdata(wr_tdata),
      .wr_tlast(wr_tlast),
      .prog_tvalid(prog_tvalid),
      .prog_tready(prog_tready),
      .prog_tdata(prog_tdata),
      .prog_tlast(prog_tlast),
      .prog_tuser(prog_tuser),
      .wcpl_tvalid(wcpl_tvalid),
      .wcpl_tready(wcpl_tready),
      .wcpl_tdata(wcpl_tdata),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq)
  );

  // register offsets
  localparam int RegId = 'h000;
  localparam int RegBuild = 'h004;
  localparam int RegStatus = 'h008;
  localparam int RegWriteStatus = 'h00C;
  localparam int RegIrqStatus = 'h010;
  localparam int RegIrqEnable = 'h014;
  localparam int RegErasedThreshold = 'h020;
  localparam int RegMsConfig = 'h024;
  localparam int RegIterLimits = 'h028;
  localparam int RegRetryEntries = 'h02C;
  localparam int RegSoftSteps = 'h030;
  localparam int RegSweepConfig = 'h034;
  localparam int RegBfConfig = 'h038;
  localparam int RegCounters = 'h040;
  localparam int RegWriteSentCount = 'h060;
  localparam int RegWriteLengthCount = 'h064;
  localparam int RegRebuildConfig = 'h068;
  localparam int RegRebuildPageBits = 'h06C;
  localparam int RegRebuildStatus = 'h070;
  localparam int RegRebuildCounters = 'h074;
  localparam int RegStripeMembers = 'h0C0;
  localparam int RegStripeMember = 'h1000;
  localparam int RegRetryTable = 'h200;
  localparam int RegLlrTable = 'h400;
  localparam int RegStats = 'h800;

  tvn_tb_config cfg;
  tvn_tb_nand flash;
  tvn_tb_scoreboard sb;
  tvn_tb_rng rng;
  string test_name;
  int unsigned seed;

  longint cycle;
  longint stalls;
  int reset_edges;
  longint release_cycle;

  // knobs, percentages are per cycle or per burst
  int cmd_rate;
  int fcmd_ready_rate;
  int out_ready_rate;
  int cpl_ready_rate;
  int fdata_gap_rate;
  int read_time;
  int read_jitter;
  int fault_rate;
  int short_rate;
  // beats of a short burst, random when 0
  int short_beats;
  int long_rate;
  int wrong_page_rate;
  bit hold_bursts;
  int pause_at_beat;
  int pause_tier;
  bit burst_paused;
  longint cpl_ready_at;
  longint apb_write_cycle;
  longint cpl_take_cycle;

  // directed faults, delays and corrupt data by ladder position
  tvn_tb_request rule_request[$];
  int rule_tier[$];
  int rule_index[$];
  int rule_delay[$];
  bit rule_fault[$];
  bit rule_garbage[$];
  int rule_beats[$];
  // read faults by page, the bursts still to fault or -1 for every burst
  int page_faults[longint];

  // command driver
  bit [127:0] cmd_beats[$];
  tvn_tb_request cmd_requests[$];

  // channel sequencer model
  tvn_tb_read outstanding[$];
  tvn_tb_read presented_read;
  int unknown_bursts[$];
  int unknown_errors[$];
  int forced_errors[$];
  bit burst_active;
  tvn_tb_read burst_read;
  int burst_id;
  bit burst_owned;
  bits_t burst_bits;
  int burst_beat;
  int burst_total;
  int burst_fault_beat;
  int max_outstanding;

  // output and completion monitors
  int stream_tag;
  bit cpl_waiting;
  longint cpl_presented;
  longint out_stall_cycles;
  longint first_out_cycle;
  longint last_out_cycle;

  // write driver, knobs in percent per cycle
  tvn_tb_rng write_rng;
  tvn_tb_write_checker writes;
  tvn_tb_write write_queue[$];
  int write_beat;
  int wr_gap_rate;
  int prog_ready_rate;
  int wcpl_ready_rate;
  // prog_tready is held low while the next program beat has this index, the header being 0
  int prog_pause_beat;
  bit prog_paused;
  bit wcpl_hold;

  // channel sequencer model, program side
  real program_ber;
  bit program_active;
  int program_count;
  bit [127:0] program_header;
  bits_t program_codeword;
  tvn_tb_write program_packet;
  int programmed_pages;
  int program_cut;
  int program_aborted;
  int program_bad_length;
  int program_stray;
  longint irq_rise_cycle;
  bit irq_before;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic bit percent(int rate);
    return rate >= 100 || (rate > 0 && rng.below(100) < rate);
  endfunction

  function automatic void clear_channel();
    outstanding.delete();
    unknown_bursts.delete();
    unknown_errors.delete();
    presented_read = null;
    burst_active = 0;
    burst_read = null;
    burst_paused = 0;
  endfunction

  function automatic int rule_for(tvn_tb_read read);
    foreach (rule_request[i])
    if (rule_request[i] == read.request && rule_tier[i] == read.tier &&
        rule_index[i] == read.tier_index)
      return i;
    return -1;
  endfunction

  function automatic void start_burst();
    tvn_tb_read candidate;
    int forced;
    int pick;
    int ready[$];

    // an unknown burst takes its error, coded as in forced_errors, from unknown_errors
    if (unknown_bursts.size() > 0) begin
      burst_read = null;
      burst_id   = unknown_bursts.pop_front();
      burst_bits = new[N];
      foreach (burst_bits[i]) burst_bits[i] = byte'(rng.below(2));
      forced = unknown_errors.size() > 0 ? unknown_errors.pop_front() : 0;
      burst_total = BurstBeats;
      if (forced == 2) burst_total -= rng.range(1, BurstBeats - 1);
      if (forced == 3) burst_total += rng.range(1, 4);
      burst_fault_beat = forced == 1 ? rng.range(0, burst_total - 1) : -1;
      burst_beat = 0;
      burst_active = 1;
      return;
    end
    if (hold_bursts) return;

    // any ready read may go next, which returns dies out of order
    foreach (outstanding[i]) if (outstanding[i].ready_cycle <= cycle) ready.push_back(i);
    if (ready.size() == 0) return;
    pick = ready[rng.below(ready.size())];
    candidate = outstanding[pick];
    outstanding.delete(pick);

    burst_read = candidate;
    burst_id   = candidate.read_id;
    if (flash.exists(candidate.die, candidate.page_addr, candidate.cw_index))
      burst_bits = flash.read(
          flash.lookup(
              candidate.die, candidate.page_addr, candidate.cw_index
          ),
          candidate.page_type,
          candidate.offsets
      );
    else begin
      burst_bits = new[N];
      foreach (burst_bits[i]) burst_bits[i] = byte'(rng.below(2));
    end
    forced = forced_errors.size() > 0 ? forced_errors.pop_front() : 0;
    if (page_faults.exists(page_key(candidate.die, candidate.page_addr, candidate.cw_index))) begin
      forced = 1;
      if (page_faults[page_key(candidate.die, candidate.page_addr, candidate.cw_index)] > 0 &&
          --page_faults[page_key(candidate.die, candidate.page_addr, candidate.cw_index)] == 0)
        page_faults.delete(page_key(candidate.die, candidate.page_addr, candidate.cw_index));
    end
    if (rule_for(candidate) >= 0) begin
      if (rule_fault[rule_for(candidate)]) forced = 1;
      if (rule_garbage[rule_for(candidate)]) foreach (burst_bits[i]) burst_bits[i] ^= 1;
    end
    candidate.fault = forced == 1 || (forced == 0 && percent(fault_rate));
    candidate.length_delta = 0;
    if (forced == 2 || (forced == 0 && !candidate.fault && percent(short_rate)))
      candidate.length_delta = short_beats > 0 ? short_beats - BurstBeats :
          -rng.range(1, BurstBeats - 1);
    else if (forced == 3 || (forced == 0 && !candidate.fault && percent(long_rate)))
      candidate.length_delta = rng.range(1, 4);
    if (rule_for(candidate) >= 0 && rule_beats[rule_for(candidate)] > 0)
      candidate.length_delta = rule_beats[rule_for(candidate)] - BurstBeats;
    if (forced == 4 || (forced == 0 && !candidate.fault && candidate.length_delta == 0 && percent(
            wrong_page_rate
        )))
      burst_bits = other_codeword(candidate);
    burst_total = BurstBeats + candidate.length_delta;
    burst_fault_beat = candidate.fault ? rng.range(0, burst_total - 1) : -1;
    burst_beat = 0;
    burst_active = 1;
  endfunction

  // a clean codeword of another page has a zero syndrome and fails the CRC
  function automatic bits_t other_codeword(tvn_tb_read read);
    longint keys[$];
    longint own;
    own = page_key(read.die, read.page_addr, read.cw_index);
    foreach (flash.pages[key]) if (key != own) keys.push_back(key);
    if (keys.size() == 0) return burst_bits;
    return flash.pages[keys[rng.below(keys.size())]].codeword;
  endfunction

  function automatic bit [127:0] burst_word(int beat);
    bit [127:0] word;
    if (beat >= BurstBeats) return {rng.next(), rng.next()};
    for (int i = 0; i < 128; i++) word[i] = burst_bits[128*beat+i][0];
    return word;
  endfunction

  function automatic void command_step();
    tvn_tb_request request;
    bit [127:0] beat;
    int tag;

    if (cmd_tvalid && cmd_tready) begin
      beat = cmd_beats.pop_front();
      request = cmd_requests.pop_front();
      tag = int'(beat[12:8]);
      if (beat[7:0] == 8'h01 && beat[26:24] != 3'd7) begin
        if (sb.busy.exists(tag)) sb.bump(CountBusyTag, 1);
        else if (request != null) sb.on_accept(request, cycle, stalls);
      end else if (beat[7:0] == 8'h02) sb.on_cancel(tag, cycle);
      else sb.bump(CountBadOpcode, 1);
    end

    if (!(cmd_tvalid && !cmd_tready)) begin
      if (cmd_beats.size() > 0 && percent(cmd_rate)) begin
        cmd_tvalid <= 1'b1;
        cmd_tdata  <= cmd_beats[0];
      end else begin
        cmd_tvalid <= 1'b0;
        cmd_tdata  <= {rng.next(), rng.next()};
      end
    end
  endfunction

  function automatic void flash_command_step();
    tvn_tb_read read;

    if (fcmd_valid && presented_read == null) begin
      read = new();
      read.read_id = int'(fcmd_read_id);
      read.die = int'(fcmd_die);
      read.page_addr = int'(fcmd_page_addr);
      read.cw_index = int'(fcmd_cw_index);
      read.page_type = int'(fcmd_page_type);
      read.present_cycle = cycle;
      for (int i = 0; i < ReadLevelCount; i++)
      read.offsets[i] = int'($signed(fcmd_offsets[8*i+:8]));
      sb.on_flash_command(read);
      presented_read = read;
    end

    if (fcmd_valid && fcmd_ready) begin
      read = presented_read;
      presented_read = null;
      read.issue_cycle = cycle;
      read.ready_cycle = cycle + read_time + (read_jitter > 0 ? rng.below(read_jitter) : 0);
      if (rule_for(read) >= 0) read.ready_cycle += rule_delay[rule_for(read)];
      outstanding.push_back(read);
      if (outstanding.size() > max_outstanding) max_outstanding = outstanding.size();
      if (outstanding.size() > 32) sb.error("more than 32 reads outstanding");
    end

    fcmd_ready <= percent(fcmd_ready_rate);
  endfunction

  function automatic void flash_data_step();
    // the read ID is looked up at the first beat
    if (fdata_tvalid && fdata_tready) begin
      if (burst_beat == 0) burst_owned = sb.owner.exists(burst_id);
      burst_beat++;
      if (fdata_tlast) begin
        if (burst_read == null && !burst_owned) sb.bump(CountUnknownId, sb.counts_exact);
        else
          sb.on_burst(burst_id, burst_read, burst_bits, burst_read != null && burst_read.fault,
                      burst_read != null ? burst_read.length_delta : 0, cycle);
        if (burst_read != null) burst_read.sent = 1;
        burst_active = 0;
      end
    end

    if (fdata_tvalid && !fdata_tready) return;
    if (!burst_active) start_burst();
    burst_paused = burst_active && pause_at_beat >= 0 && burst_beat == pause_at_beat &&
        (pause_tier < 0 || (burst_read != null && burst_read.tier == pause_tier));
    if (burst_active && !burst_paused && !percent(fdata_gap_rate)) begin
      fdata_tvalid <= 1'b1;
      fdata_tid <= 5'(burst_id);
      fdata_tdata <= burst_word(burst_beat);
      fdata_tlast <= burst_beat == burst_total - 1;
      fdata_tuser <= burst_beat == burst_fault_beat;
    end else begin
      fdata_tvalid <= 1'b0;
      fdata_tlast  <= 1'b0;
      fdata_tuser  <= 1'b0;
    end
  endfunction

  function automatic void output_step();
    // no gap inside a request
    if (stream_tag >= 0 && !out_tvalid)
      sb.error($sformatf("out_tvalid low inside the stream of tag %0d", stream_tag));
    if (out_tvalid && out_tready) begin
      if (stream_tag >= 0 && stream_tag != int'(out_tid))
        sb.error($sformatf(
                 "output beat of tag %0d inside the stream of tag %0d", out_tid, stream_tag));
      stream_tag = out_tlast ? -1 : int'(out_tid);
      sb.on_output(int'(out_tid), out_tdata, out_tlast, cycle);
      if (first_out_cycle < 0) first_out_cycle = cycle;
      last_out_cycle = cycle;
    end
    if (!out_tready) out_stall_cycles++;
    out_tready <= percent(out_ready_rate);
  endfunction

  function automatic void completion_step();
    if (cpl_tvalid && !cpl_waiting) begin
      cpl_waiting   = 1;
      cpl_presented = cycle;
    end
    if (cpl_tvalid && cpl_tready) begin
      cpl_take_cycle = cycle;
      sb.on_completion(cpl_tdata, cpl_presented, cycle, stalls);
      cpl_waiting = 0;
    end
    cpl_tready <= percent(cpl_ready_rate) || cycle == cpl_ready_at;
  endfunction

  // the write side draws from its own generator, so tests without writes keep their streams
  function automatic bit write_percent(int rate);
    return rate >= 100 || (rate > 0 && write_rng.below(100) < rate);
  endfunction

  function automatic bit [127:0] write_word(tvn_tb_write packet, int beat);
    return beat == 0 ? packet.header : packet.beats[beat-1];
  endfunction

  function automatic void drive_write_idle();
    wr_tvalid <= 1'b0;
    wr_tdata  <= {write_rng.next(), write_rng.next()};
    wr_tlast  <= write_rng.next() % 2 == 1;
  endfunction

  function automatic void drive_write_beat();
    wr_tvalid <= 1'b1;
    wr_tdata  <= write_word(write_queue[0], write_beat);
    wr_tlast  <= write_beat == write_queue[0].beats.size();
  endfunction

  function automatic void write_step();
    tvn_tb_write packet;

    if (wr_tvalid && wr_tready) begin
      packet = write_queue[0];
      if (write_beat == 0) writes.on_header(packet, cycle);
      if (write_beat == packet.beats.size()) begin
        writes.on_last_in(packet, cycle);
        void'(write_queue.pop_front());
        write_beat = 0;
      end else write_beat++;
    end

    if (wr_tvalid && !wr_tready) return;
    if (write_queue.size() > 0 && !write_percent(wr_gap_rate)) drive_write_beat();
    else if (wr_tvalid || write_queue.size() > 0) drive_write_idle();
  endfunction

  // the sequencer model is handed the write packet the checker expects, to record its fate
  function automatic void program_step();
    tvn_tb_write packet;
    if (prog_tvalid && prog_tready) begin
      packet = writes.programs.size() > 0 ? writes.programs[0] : null;
      writes.on_program(prog_tdata, prog_tlast, prog_tuser, cycle);
      sequencer_program_beat(packet);
    end
    prog_paused = prog_pause_beat >= 0 && writes.program_beat == prog_pause_beat &&
        writes.programs.size() > 0;
    prog_tready <= write_percent(prog_ready_rate) && !prog_paused;
  endfunction

  function automatic void program_drop(ref int count, input string reason);
    count++;
    if (program_packet != null) begin
      program_packet.dropped = 1;
      program_packet.drop_reason = reason;
    end
    program_active = 0;
  endfunction

  // a packet is programmed only when it starts with the start flag, has exactly 1 + N/128
  // beats with TLAST on the last and on no other, and its last beat has no abort flag
  function automatic void sequencer_program_beat(tvn_tb_write packet);
    if (prog_tuser[0]) begin
      if (program_active) program_drop(program_cut, "cut by a new start flag");
      program_active = 1;
      program_count = 0;
      program_header = prog_tdata;
      program_packet = packet;
      program_codeword = new[N];
      if (prog_tlast) program_drop(program_bad_length, "TLAST on the header beat");
      return;
    end
    if (!program_active) begin
      program_stray++;
      return;
    end
    if (program_count < BurstBeats)
      for (int i = 0; i < 128; i++) program_codeword[128*program_count+i] = byte'(prog_tdata[i]);
    program_count++;
    if (!prog_tlast) return;
    if (program_count != BurstBeats) program_drop(program_bad_length, "TLAST on another beat");
    else if (prog_tuser[1]) program_drop(program_aborted, "abort flag on the last beat");
    else program_commit();
  endfunction

  function automatic void program_commit();
    int die;
    int page_addr;
    int cw_index;
    int page_type;
    bits_t info;
    cells_e cells;
    real raw_ber;
    real retention;
    program_active = 0;
    die = int'(program_header[20:16]);
    page_addr = int'(program_header[55:32]);
    cw_index = int'(program_header[65:64]);
    page_type = int'(program_header[26:24]);
    // the NAND model has no cells for page type 7
    if (page_type >= PageTypeCount) return;

    // the read-back is held against the host data when the packet is known, and against
    // the descrambled codeword otherwise
    cells   = CellsNormal;
    raw_ber = program_ber;
    retention = 0.0;
    if (program_packet != null && program_packet.die == die &&
        program_packet.page_addr == page_addr && program_packet.cw_index == cw_index) begin
      info = program_packet.info;
      cells = program_packet.cells;
      raw_ber = program_packet.raw_ber;
      retention = program_packet.retention;
    end else begin
      info = new[K];
      foreach (info[i]) info[i] = program_codeword[i];
      scramble(seed_of(die, page_addr, cw_index), info);
    end
    void'(flash.program_page(
        die, page_addr, cw_index, page_type, program_codeword, info, cells, raw_ber, retention
    ));
    programmed_pages++;
    if (program_packet != null) begin
      program_packet.programmed = 1;
      program_packet.program_done_cycle = cycle;
    end
  endfunction

  function automatic void write_completion_step();
    tvn_tb_write head;
    if (wcpl_tvalid && writes.completions.size() == 0)
      sb.error($sformatf(
               "write completion 0x%04h presented before its program packet ended", wcpl_tdata));
    if (writes.completions.size() > 0) begin
      head = writes.completions[0];
      if (head.queued_behind == 0 && head.queued_cycle == cycle - 1 && !wcpl_tvalid)
        sb.error(
            $sformatf(
            "completion of %s not presented in the cycle after its last program beat", head.name()
            ));
    end
    if (wcpl_tvalid && wcpl_tready) writes.on_completion(wcpl_tdata, cycle);
    wcpl_tready <= write_percent(wcpl_ready_rate) && !wcpl_hold;
  endfunction

  // reset cuts the packet being driven, and the next one waits on the port with its header
  function automatic void write_reset();
    if (write_beat > 0) begin
      write_queue[0].cut = 1;
      void'(write_queue.pop_front());
      write_beat = 0;
    end
    writes.on_reset();
    if (write_queue.size() > 0) drive_write_beat();
    else drive_write_idle();
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_edges++;
      if (reset_edges > 1 && (cmd_tready || fdata_tready || pready || fcmd_valid || out_tvalid ||
                              cpl_tvalid || irq || wr_tready || prog_tvalid || wcpl_tvalid))
        sb.error("a ready, valid or irq is high during reset");
      write_reset();
      if (cmd_beats.size() > 0) begin
        cmd_tvalid <= 1'b1;
        cmd_tdata  <= cmd_beats[0];
      end else cmd_tvalid <= 1'b0;
      fdata_tvalid <= 1'b0;
      fdata_tlast  <= 1'b0;
      fdata_tuser  <= 1'b0;
      cpl_waiting = 0;
      stream_tag  = -1;
    end else begin
      if (reset_edges > 0) release_cycle = cycle;
      if (reset_edges > 0 && !wr_tready)
        sb.error("wr_tready is low in the first cycle after reset");
      reset_edges = 0;
      if (!cmd_tready) sb.error("cmd_tready is low out of reset");
      if (!out_tready || !cpl_tready) stalls++;
      if (psel && penable && pready && pwrite) apb_write_cycle = cycle;
      // descriptors follow every write the block takes, whoever drives the bus
      if (psel && penable && pready && pwrite && !pslverr)
        cfg.apb_written(int'(paddr), pwdata, cycle);
      command_step();
      flash_command_step();
      flash_data_step();
      output_step();
      completion_step();
      write_completion_step();
      program_step();
      write_step();
      if (irq && !irq_before) irq_rise_cycle = cycle;
      irq_before = irq;
    end
  end

  // stream rules on the block outputs
  property stable_while_waiting(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  assert property (stable_while_waiting(
      fcmd_valid,
      fcmd_ready,
      {
        fcmd_read_id, fcmd_die, fcmd_page_addr, fcmd_cw_index, fcmd_page_type, fcmd_offsets
      }
  ))
  else sb.error("flash command changed while waiting");
  assert property (stable_while_waiting(out_tvalid, out_tready, {out_tdata, out_tid, out_tlast}))
  else sb.error("output beat changed while waiting");
  assert property (stable_while_waiting(cpl_tvalid, cpl_tready, cpl_tdata))
  else sb.error("completion changed while waiting");
  assert property (stable_while_waiting(
      prog_tvalid, prog_tready, {prog_tdata, prog_tlast, prog_tuser}
  ))
  else sb.error("program beat changed while waiting");
  assert property (stable_while_waiting(wcpl_tvalid, wcpl_tready, wcpl_tdata))
  else sb.error("write completion changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        cmd_tready,
        fcmd_valid,
        fdata_tready,
        out_tvalid,
        cpl_tvalid,
        wr_tready,
        prog_tvalid,
        wcpl_tvalid,
        pready,
        irq
      }
  ))
  else sb.error("control output is X");
  assert property (@(posedge clk) disable iff (!rst_n) prog_tvalid |-> !$isunknown(
      {prog_tdata, prog_tlast, prog_tuser}
  ))
  else sb.error("program beat is X");
  assert property (@(posedge clk) disable iff (!rst_n) wcpl_tvalid |-> !$isunknown(wcpl_tdata))
  else sb.error("write completion is X");

  `include "tvn_tb_tests.svh"
  `include "tvn_tb_soft_tests.svh"
  `include "tvn_tb_kill_tests.svh"
  `include "tvn_tb_stress_tests.svh"
  `include "tvn_tb_meet_tests.svh"
  `include "tvn_tb_spec_tests.svh"
  `include "tvn_tb_write_tests.svh"
  `include "tvn_tb_write_perf_tests.svh"
  `include "tvn_tb_rebuild_tests.svh"
  `include "tvn_tb_rebuild_meet_tests.svh"
  `include "tvn_tb_rebuild_time_tests.svh"
  `include "tvn_tb_decode_reset_tests.svh"
  `include "tvn_tb_history_tests.svh"

  initial begin
    rst_n = 1'b0;
    cmd_tvalid = 1'b0;
    cmd_tdata = '0;
    fcmd_ready = 1'b0;
    fdata_tvalid = 1'b0;
    fdata_tdata = '0;
    fdata_tid = '0;
    fdata_tlast = 1'b0;
    fdata_tuser = 1'b0;
    out_tready = 1'b0;
    cpl_tready = 1'b0;
    wr_tvalid = 1'b0;
    wr_tdata = '0;
    wr_tlast = 1'b0;
    prog_tready = 1'b0;
    wcpl_tready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    cycle = 0;
    stalls = 0;
    reset_edges = 0;
    stream_tag = -1;
    cpl_waiting = 0;
    first_out_cycle = -1;
    last_out_cycle = -1;
    out_stall_cycles = 0;
    max_outstanding = 0;
    burst_active = 0;
    presented_read = null;
    write_beat = 0;
    wr_gap_rate = 0;
    prog_ready_rate = 100;
    wcpl_ready_rate = 100;
    prog_pause_beat = -1;
    prog_paused = 0;
    wcpl_hold = 0;
    program_ber = 1.0e-3;
    program_active = 0;
    program_packet = null;
    irq_rise_cycle = -1;
    irq_before = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "clean";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tvn_model_init(Z);
    rng = new(seed);
    cfg = new(Z);
    flash = new(Z, seed * 7919 + 13);
    sb = new(cfg, flash, EnableTracker, EnableBitFlip, EnableStats);
    writes = new(sb, cfg);
    write_rng = new(seed * 104729 + 7);
    default_knobs();
    run_test();
  end
endmodule
