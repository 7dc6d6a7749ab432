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
  localparam int unsigned IndexWidth = $clog2(Depth);

  job_t slots[Depth];
  logic [Depth-1:0] filled;
  job_t kept_slots[Depth];
  logic [Depth-1:0] kept;
  job_t next_slots[Depth];
  logic [Depth-1:0] next_filled;
  logic [OccupancyWidth-1:0] kept_count;
  logic pop;

  assign pop_valid = rst_n && filled[0];
  assign pop_job = slots[0];
  assign pop = pop_valid && pop_ready;

  // kill
  // Every job of the killed request leaves the queue at the end of the kill cycle. A hard job
  // turns into a release of its buffer, and a soft job is dropped, because the assembler frees
  // its buffer on the same kill. The head stays on offer through the kill cycle, and the
  // scheduler drops it if it is taken then.
  always_comb begin
    kept_slots = slots;
    kept = filled;
    for (int unsigned index = 0; index < Depth; index++) begin
      if (kill_valid && slots[index].tag == kill_tag && slots[index].gen == kill_gen &&
          slots[index].op != JobRelease) begin
        if (slots[index].op == JobSoft) begin
          kept[index] = 1'b0;
        end else begin
          kept_slots[index].op = JobRelease;
        end
      end
    end
    if (pop) begin
      kept[0] = 1'b0;
    end
  end

  // close the gaps, then push behind the jobs kept
  always_comb begin
    logic [OccupancyWidth-1:0] position;
    next_slots  = kept_slots;
    next_filled = '0;
    position    = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      if (kept[index]) begin
        next_slots[IndexWidth'(position)] = kept_slots[index];
        next_filled[IndexWidth'(position)] = 1'b1;
        position = position + 1'b1;
      end
    end
    kept_count = position;

    if (push_valid && kept_count < OccupancyWidth'(Depth)) begin
      next_slots[IndexWidth'(kept_count)]  = push_job;
      next_filled[IndexWidth'(kept_count)] = 1'b1;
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
