module secded_check #(
    parameter int unsigned Width = 10,
    parameter int unsigned CodeBits = 15,
    parameter int unsigned Samples = 64
) (
    output bit done_o,
    output int errors_o
);

  logic [   Width-1:0] data;
  logic [CodeBits-1:0] code;
  logic [CodeBits-1:0] received;
  logic [CodeBits-1:0] fixed_code;
  logic [   Width-1:0] fixed_data;
  logic                sec;
  logic                ded;

  dtau_secded_enc #(
      .DataBits(Width)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  dtau_secded_dec #(
      .DataBits(Width)
  ) u_dec (
      .code_i(received),
      .code_o(fixed_code),
      .data_o(fixed_data),
      .sec_o (sec),
      .ded_o (ded)
  );

  // REFERENCE LAYOUT
  // Bit 0 is even parity over the word, bit p >= 1 is Hamming position p with
  // check bits at the powers of two and data in ascending order elsewhere.
  function automatic logic [CodeBits-1:0] reference_code(logic [Width-1:0] value);
    logic [CodeBits-1:0] word;
    int                  next;
    word = '0;
    next = 0;
    for (int position = 1; position < CodeBits; position++) begin
      if ($countones(position) != 1) begin
        word[position] = value[next];
        next++;
      end
    end
    for (int check = 1; check < CodeBits; check *= 2) begin
      for (int position = 1; position < CodeBits; position++) begin
        if ((position & check) != 0 && position != check) word[check] ^= word[position];
      end
    end
    word[0] = ^word;
    return word;
  endfunction

  function automatic void fail(string text);
    errors_o++;
    $error("MISMATCH secded %0d: %s", Width, text);
  endfunction

  task automatic expect_decode(string what, logic [CodeBits-1:0] clean, bit want_sec, bit want_ded);
    #1;
    if (sec !== want_sec || ded !== want_ded) begin
      fail($sformatf("%s: code %h flags sec %b ded %b", what, received, sec, ded));
    end else if (!want_ded && (fixed_code !== clean || fixed_data !== data)) begin
      fail($sformatf("%s: code %h corrected to %h data %h", what, received, fixed_code, fixed_data
           ));
    end
  endtask

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    for (int sample = 0; sample < Samples; sample ++) begin
      logic [CodeBits-1:0] clean;
      case (sample)
        0: data = '0;
        1: data = '1;
        default: data = Width'({$urandom, $urandom});
      endcase
      #1;
      clean = reference_code(data);
      if (code !== clean) fail($sformatf("data %h encoded %h expected %h", data, code, clean));

      received = clean;
      expect_decode("clean", clean, 1'b0, 1'b0);
      for (int first = 0; first < CodeBits; first++) begin
        received = clean ^ (CodeBits'(1) << first);
        expect_decode($sformatf("bit %0d", first), clean, 1'b1, 1'b0);
        for (int second = first + 1; second < CodeBits; second++) begin
          received = clean ^ (CodeBits'(1) << first) ^ (CodeBits'(1) << second);
          expect_decode($sformatf("bits %0d %0d", first, second), clean, 1'b0, 1'b1);
        end
      end
    end
    done_o = 1'b1;
  end

endmodule
