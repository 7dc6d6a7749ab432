module tvn_bf_popcount #(
    parameter int unsigned Width = 4096,
    parameter int unsigned CountWidth = $clog2(Width + 1)
) (
    input logic clk,
    input logic [Width-1:0] data_in,
    output logic [CountWidth-1:0] count
);

  localparam int unsigned GroupWidth = 64;
  localparam int unsigned Groups = (Width + GroupWidth - 1) / GroupWidth;
  localparam int unsigned Fan = 8;
  localparam int unsigned Sums = (Groups + Fan - 1) / Fan;
  localparam int unsigned PaddedWidth = Groups * GroupWidth;
  localparam int unsigned GroupCountWidth = $clog2(GroupWidth + 1);

  logic [PaddedWidth-1:0] padded;
  logic [GroupCountWidth-1:0] group_count[Groups];
  logic [CountWidth-1:0] partial[Sums];

  assign padded = PaddedWidth'(data_in);

  // 64-bit groups
  always_ff @(posedge clk) begin
    for (int g = 0; g < Groups; g++) begin
      group_count[g] <= GroupCountWidth'($countones(padded[g*GroupWidth+:GroupWidth]));
    end
  end

  // groups of eight
  always_ff @(posedge clk) begin
    for (int s = 0; s < Sums; s++) begin
      logic [CountWidth-1:0] sum;
      sum = '0;
      for (int g = s * Fan; g < (s + 1) * Fan && g < Groups; g++) begin
        sum = sum + CountWidth'(group_count[g]);
      end
      partial[s] <= sum;
    end
  end

  // total
  always_ff @(posedge clk) begin
    logic [CountWidth-1:0] sum;
    sum = '0;
    for (int s = 0; s < Sums; s++) begin
      sum = sum + partial[s];
    end
    count <= sum;
  end

endmodule
