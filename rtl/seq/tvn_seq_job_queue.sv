module tvn_seq_job_queue
  import tvn_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk,
    input logic rst_n,

    input logic push_valid,
    input job_t push_job,

    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,

    output logic pop_valid,
    input  logic pop_ready,
    output job_t pop_job,

    output logic [$clog2(Depth+1)-1:0] count,
    output logic [TagCount-1:0] busy
);

  localparam int unsigned OccupancyWidth = $clog2(Depth + 1);

  job_t slots[Depth];
  logic [Depth-1:0] filled;
  job_t next_slots[Depth];
  logic [Depth-1:0] next_filled;
  logic pop;
  logic placed;

  assign pop_valid = rst_n && filled[0];
  assign pop_job = slots[0];
  assign pop = pop_valid && pop_ready;

  // kill, shift and push
  // A kill turns every hard job behind the head into a release of its buffer. The head is
  // already on offer and leaves unchanged, and its decode result is later dropped by
  // generation. A soft job is left as it is, because the assembler frees its buffer on the
  // same kill and a release would name a hard buffer the request never held.
  always_comb begin
    next_slots  = slots;
    next_filled = filled;

    for (int unsigned index = 1; index < Depth; index++) begin
      if (kill_valid && slots[index].tag == kill_tag && slots[index].gen == kill_gen &&
          slots[index].op != JobSoft) begin
        next_slots[index].op = JobRelease;
      end
    end

    if (pop) begin
      for (int unsigned index = 0; index + 1 < Depth; index++) begin
        next_slots[index] = next_slots[index+1];
      end
      next_filled = filled >> 1;
    end

    placed = 1'b0;
    if (push_valid) begin
      for (int unsigned index = 0; index < Depth; index++) begin
        if (!next_filled[index] && !placed) begin
          next_slots[index] = push_job;
          next_filled[index] = 1'b1;
          placed = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled <= '0;
    end else begin
      filled <= next_filled;
    end
  end

  always_ff @(posedge clk) begin
    slots <= next_slots;
  end

  // occupancy and tags held
  always_comb begin
    count = '0;
    busy  = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      count = count + OccupancyWidth'(filled[index]);
      if (filled[index]) begin
        busy[slots[index].tag] = 1'b1;
      end
    end
  end

endmodule
