// Hamming distance of the link flit CRC and of the training set check
//
// Both checks are linear, so the syndrome of an error pattern (received check
// XOR the check computed again) is the XOR of the syndromes of its single-bit
// errors. We compute the syndrome of every single-bit error, the data bits
// through kz_ll_crc and the package's set_check, and show that no sum of one, two
// or three of them is zero: none is zero, all are distinct, and no pair sums to a
// third. That is a distance of at least 4, every error of up to three bits found.
module tb_ll_crc;
  import kz_ll_pkg::*;

  localparam int unsigned SetDataBits = ChunkWidth - SetCheckWidth;

  typedef logic [CrcWidth-1:0] crc_t;
  typedef logic [SetCheckWidth-1:0] check_t;

  logic        [CheckedBits-1:0] data;
  crc_t                          crc;

  int unsigned                   checks;
  int unsigned                   errors;

  kz_ll_crc u_dut (
    .data_i(data),
    .crc_o (crc)
  );

  function automatic void check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  task automatic crc_of(input logic [CheckedBits-1:0] value, output crc_t result);
    data = value;
    #1;
    result = crc;
  endtask

  // Distance of at least 4 from the syndromes of the single-bit errors
  function automatic void check_distance(input string name, input logic [31:0] syndrome[],
                                         input int unsigned width);
    int unsigned position[logic [31:0]];
    int unsigned zero;
    int unsigned same;
    int unsigned triple;
    zero   = 0;
    same   = 0;
    triple = 0;

    foreach (syndrome[i]) begin
      if (syndrome[i] == '0) begin
        zero++;
      end else if (position.exists(syndrome[i])) begin
        same++;
      end else begin
        position[syndrome[i]] = i;
      end
    end

    for (int i = 0; i < syndrome.size(); i++) begin
      for (int j = i + 1; j < syndrome.size(); j++) begin
        if (position.exists(syndrome[i] ^ syndrome[j])) begin
          triple++;
        end
      end
    end

    check(zero == 0, $sformatf("%s: %0d single-bit errors give syndrome 0", name, zero));
    check(same == 0, $sformatf("%s: %0d double-bit errors give syndrome 0", name, same));
    check(triple == 0, $sformatf("%s: %0d triple-bit errors give syndrome 0", name, triple));
    $display("%s: %0d bits, %0d single, %0d double and %0d triple errors, %0d undetected", name,
             width, width, width * (width - 1) / 2, width * (width - 1) * (width - 2) / 6,
             zero + same + triple);
  endfunction

  initial begin
    logic              [CheckedBits-1:0] value_a;
    logic              [CheckedBits-1:0] value_b;
    crc_t                                crc_zero;
    crc_t                                crc_a;
    crc_t                                crc_b;
    crc_t                                crc_both;
    logic              [           31:0] flit_syndrome[];
    logic              [           31:0] set_syndrome [];
    kz_ll_set_fields_t                   fields;
    kz_ll_set_t                          set;
    logic              [ ChunkWidth-1:0] flipped;
    int unsigned                         missed;
    checks = 0;
    errors = 0;

    // Expected values from a second implementation: the remainder of M(x) * x^24
    // divided by x^24 + 0x864CFB (x^8 + 0x07 for a set), found by long division on
    // Python integers with the highest bit of M as its highest power, then inverted.
    crc_of('0, crc_zero);
    check(crc_zero == 24'hFFFFFF, $sformatf("CRC of zero %h", crc_zero));
    crc_of('1, crc_a);
    check(crc_a == 24'hEC22B9, $sformatf("CRC of ones %h", crc_a));
    crc_of(CheckedBits'(1) << (CheckedBits - 1), crc_a);
    check(crc_a == 24'h65CC1A, $sformatf("CRC of bit 167 %h", crc_a));
    crc_of(CheckedBits'(1), crc_a);
    check(crc_a == 24'h79B304, $sformatf("CRC of bit 0 %h", crc_a));
    crc_of(168'h01_2345_6789_ABCD_EF01_2345_6789_ABCD_EF01_2345_6789, crc_a);
    check(crc_a == 24'h8CB5E5, $sformatf("CRC of the pattern %h", crc_a));
    check(set_check('0) == 8'hFF, "set check of zero");
    check(set_check('1) == 8'h18, "set check of ones");
    check(set_check(40'h12_3456_789A) == 8'h64, "set check of the pattern");

    // A config set for lane 2
    fields            = '0;
    fields.kind       = SetConfig;
    fields.good       = 4'hF;
    fields.expect_seq = 6'h15;
    fields.ready      = 1'b1;
    fields.flag       = 1'b1;
    set               = make_set(fields, phy_index_t'(2));
    check(set == 48'hC9B5_0000_D5F9, $sformatf("config set %h", set));
    check(set_is_good(set, phy_index_t'(2)), "config set refused on its lane");
    check(!set_is_good(set, phy_index_t'(1)), "config set taken on another lane");

    // The syndrome method needs a linear CRC: crc(a ^ b) = crc(a) ^ crc(b) ^ crc(0)
    for (int n = 0; n < 100; n++) begin
      foreach (value_a[b]) begin
        value_a[b] = 1'($urandom());
        value_b[b] = 1'($urandom());
      end
      crc_of(value_a, crc_a);
      crc_of(value_b, crc_b);
      crc_of(value_a ^ value_b, crc_both);
      check(crc_both == (crc_a ^ crc_b ^ crc_zero), "CRC not linear");
    end

    // Link flit: data bits 167:0 through the unit, CRC bits 191:168 stand alone
    flit_syndrome = new[LinkFlitWidth];
    for (int i = 0; i < CheckedBits; i++) begin
      crc_of(CheckedBits'(1) << i, crc_a);
      flit_syndrome[i] = 32'(crc_a ^ crc_zero);
    end
    for (int i = 0; i < CrcWidth; i++) begin
      flit_syndrome[CheckedBits+i] = 32'(1) << i;
    end
    check_distance("link flit CRC", flit_syndrome, LinkFlitWidth);

    // Training set: data bits 39:0, check bits 47:40
    set_syndrome = new[ChunkWidth];
    for (int i = 0; i < SetDataBits; i++) begin
      set_syndrome[i] = 32'(set_check(SetDataBits'(1) << i) ^ set_check('0));
    end
    for (int i = 0; i < SetCheckWidth; i++) begin
      set_syndrome[SetDataBits+i] = 32'(1) << i;
    end
    check_distance("training set check", set_syndrome, ChunkWidth);

    // The same for the set, directly: every error of up to three bits fails set_is_good
    missed = 0;
    for (int i = 0; i < ChunkWidth; i++) begin
      for (int j = i; j < ChunkWidth; j++) begin
        for (int k = j; k < ChunkWidth; k++) begin
          flipped = set;
          flipped[i] ^= 1'b1;
          if (j > i) begin
            flipped[j] ^= 1'b1;
          end
          if (k > j) begin
            flipped[k] ^= 1'b1;
          end
          if (set_is_good(flipped, phy_index_t'(2))) begin
            missed++;
          end
        end
      end
    end
    check(missed == 0, $sformatf("%0d errors of up to three bits pass set_is_good", missed));

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
