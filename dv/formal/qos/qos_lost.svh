// Decisions a requester with credit has lost in a row, and its distance from
// the last pick. The including wrapper declares NR, decision, granted,
// candidate and below.
reg [4*NR-1:0] lost_reg;
reg [     3:0] below_count;
reg [4*NR-1:0] distance;

always @(*) begin : p_distance
  integer r;
  below_count = 4'd0;
  for (r = 0; r < NR; r = r + 1) below_count = below_count + {3'd0, below[r]};
  for (r = 0; r < NR; r = r + 1) begin
    distance[4*r+:4] = (r[3:0] >= below_count) ? r[3:0] - below_count : r[3:0] + NR - below_count;
  end
end

always @(posedge clk) begin : p_lost
  integer r;
  for (r = 0; r < NR; r = r + 1) begin
    if (!rst_n) lost_reg[4*r+:4] <= 4'd0;
    else if (decision)
      lost_reg[4*r+:4] <= (candidate[r] && !granted[r]) ? lost_reg[4*r+:4] + 4'd1 : 4'd0;
  end
end
