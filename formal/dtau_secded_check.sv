module dtau_secded_check #(
    parameter int unsigned DataBits = 10
) (
    input logic [DataBits-1:0] data_i,
    input logic [         7:0] first_i,   // positions of the injected flips
    input logic [         7:0] second_i
);

  localparam int unsigned CheckBits = $clog2(DataBits + $clog2(DataBits + 1) + 1);
  localparam int unsigned CodeBits = DataBits + CheckBits + 1;

  // REFERENCE CODE
  function automatic logic [CodeBits-1:0] reference_code(logic [DataBits-1:0] data);
    logic [CodeBits-1:0] word;
    int unsigned next;
    word = '0;
    next = 0;
    for (int unsigned position = 1; position < CodeBits; position++) begin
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

  // ENCODE AND INJECT
  logic [CodeBits-1:0] code;
  logic [CodeBits-1:0] first_flip;
  logic [CodeBits-1:0] second_flip;
  logic                first_in_word;
  logic                second_in_word;

  dtau_secded_enc #(
      .DataBits(DataBits)
  ) u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  assign first_in_word  = 32'(first_i) < CodeBits;
  assign second_in_word = 32'(second_i) < CodeBits && second_i != first_i;
  assign first_flip     = CodeBits'(1) << first_i;
  assign second_flip    = CodeBits'(1) << second_i;

  // DECODE
  logic [CodeBits-1:0] clean_code;
  logic [DataBits-1:0] clean_data;
  logic                clean_sec;
  logic                clean_ded;
  logic [CodeBits-1:0] single_code;
  logic [DataBits-1:0] single_data;
  logic                single_sec;
  logic                single_ded;
  logic [CodeBits-1:0] double_code;
  logic [DataBits-1:0] double_data;
  logic                double_sec;
  logic                double_ded;

  dtau_secded_dec #(
      .DataBits(DataBits)
  ) u_clean_dec (
      .code_i(code),
      .code_o(clean_code),
      .data_o(clean_data),
      .sec_o (clean_sec),
      .ded_o (clean_ded)
  );

  dtau_secded_dec #(
      .DataBits(DataBits)
  ) u_single_dec (
      .code_i(code ^ first_flip),
      .code_o(single_code),
      .data_o(single_data),
      .sec_o (single_sec),
      .ded_o (single_ded)
  );

  dtau_secded_dec #(
      .DataBits(DataBits)
  ) u_double_dec (
      .code_i(code ^ first_flip ^ second_flip),
      .code_o(double_code),
      .data_o(double_data),
      .sec_o (double_sec),
      .ded_o (double_ded)
  );

  // PROPERTIES
  always_comb begin
    code_layout : assert (code == reference_code(data_i));

    clean_word : assert (clean_data == data_i && clean_code == code && !clean_sec && !clean_ded);

    if (first_in_word) begin
      single_corrected : assert (single_data == data_i && single_code == code && single_sec && !single_ded);
    end

    if (first_in_word && second_in_word) begin
      double_flagged : assert (double_ded && !double_sec);
    end
  end

  // CODE WIDTH AND DEFAULT WORD
  // The check bits are sized by a formula shared with the RTL, so the code
  // width is compared with the figures of the specification.
  function automatic int unsigned spec_code_bits(int unsigned data_bits);
    case (data_bits)
      8: return 13;
      10: return 15;
      16: return 22;
      18: return 24;
      32: return 39;
      default: return 0;
    endcase
  endfunction

  localparam logic [CodeBits-1:0] DefaultCode = (DataBits == dtau_pkg::CalFactorBits) ?
      CodeBits'('h2112) : '0;
  localparam logic [DataBits-1:0] DefaultData = (DataBits == dtau_pkg::CalFactorBits) ?
      DataBits'(dtau_pkg::CalDefault) : '0;

  always_comb begin
    code_bits : assert (CodeBits == spec_code_bits(DataBits));
    default_codeword : assert (reference_code(DefaultData) == DefaultCode);
  end

endmodule
