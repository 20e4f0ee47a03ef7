module dtau_secded_sva #(
    parameter int unsigned Width = 10,
    parameter int unsigned Ports = 1,
    localparam int unsigned CheckBits = $clog2(Width + $clog2(Width + 1) + 1),
    localparam int unsigned CodeBits = Width + CheckBits + 1
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [1:0][Ports-1:0][CodeBits-1:0] ram_rdata,
    input logic [1:0][Ports-1:0][CodeBits-1:0] fixed_code,
    input logic [1:0][Ports-1:0][   Width-1:0] fixed_data,
    input logic [1:0][Ports-1:0]               word_sec,
    input logic [1:0][Ports-1:0]               word_ded
);

  // REFERENCE CODE
  function automatic logic [Width-1:0] reference_data(logic [CodeBits-1:0] word);
    logic [Width-1:0] data;
    int unsigned next;
    data = '0;
    next = 0;
    for (int unsigned position = 3; position < CodeBits; position++) begin
      if ((position & (position - 1)) != 0) begin
        data[next] = word[position];
        next++;
      end
    end
    return data;
  endfunction

  function automatic logic [CodeBits-1:0] reference_code(logic [Width-1:0] data);
    logic [CodeBits-1:0] word;
    int unsigned next;
    word = '0;
    next = 0;
    for (int unsigned position = 3; position < CodeBits; position++) begin
      if ((position & (position - 1)) != 0) begin
        word[position] = data[next];
        next++;
      end
    end
    for (int unsigned check = 1; check < CodeBits; check = check * 2) begin
      for (int unsigned position = check + 1; position < CodeBits; position++) begin
        if ((position & check) != 0) word[check] ^= word[position];
      end
    end
    word[0] = ^word[CodeBits-1:1];
    return word;
  endfunction

  // Distance 0 or 1 to the nearest codeword, 2 when no codeword is that close.
  function automatic logic [1:0] distance(logic [CodeBits-1:0] word);
    if (reference_code(reference_data(word)) == word) return 2'd0;
    for (int unsigned position = 0; position < CodeBits; position++) begin
      logic [CodeBits-1:0] flipped;
      flipped = word ^ (CodeBits'(1) << position);
      if (reference_code(reference_data(flipped)) == flipped) return 2'd1;
    end
    return 2'd2;
  endfunction

  function automatic logic [CodeBits-1:0] nearest(logic [CodeBits-1:0] word);
    for (int unsigned position = 0; position < CodeBits; position++) begin
      logic [CodeBits-1:0] flipped;
      flipped = word ^ (CodeBits'(1) << position);
      if (reference_code(reference_data(flipped)) == flipped) return flipped;
    end
    return word;
  endfunction

  // PROPERTIES PER REPLICA
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar replica = 0; replica < Ports; replica++) begin : g_replica
      logic [CodeBits-1:0] word;
      logic                known;

      assign word  = ram_rdata[bank][replica];
      assign known = !$isunknown(word);

      clean_word :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          known && distance(word) == 2'd0
          |-> fixed_data[bank][replica] == reference_data(word)
              && fixed_code[bank][replica] == word
              && !word_sec[bank][replica] && !word_ded[bank][replica]);

      single_corrected :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          known && distance(word) == 2'd1
          |-> fixed_code[bank][replica] == nearest(word)
              && fixed_data[bank][replica] == reference_data(nearest(word))
              && word_sec[bank][replica] && !word_ded[bank][replica]);

      double_flagged :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          known && distance(word) == 2'd2
          |-> word_ded[bank][replica] && !word_sec[bank][replica]);
    end
  end

endmodule
