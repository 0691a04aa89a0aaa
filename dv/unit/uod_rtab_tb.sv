// ============================================================================
// uod_rtab_tb.sv : hard-repair entry code and table RAM testbench
// ============================================================================

module uod_rtab_tb;

  `include "uod_geom.vh"

  localparam int BITS = UOD_RTAB_ENT_W;
  localparam int DATA_BITS = 18;
  localparam int ENTRIES = UOD_NUM_HARD;
  localparam int WORDS = UOD_NUM_BANKS;
  localparam int WORD_BITS = UOD_RTAB_WORD_W;
  localparam int RANDOM_ENTRIES = 48;

  typedef logic [BITS-1:0] entry_t;
  typedef logic [DATA_BITS-1:0] data_t;
  typedef logic [WORD_BITS-1:0] word_t;

  // Hamming positions of d0 to d17
  localparam int DATA_POSITION[DATA_BITS] = '{
      3,
      5,
      6,
      7,
      9,
      10,
      11,
      12,
      13,
      14,
      15,
      17,
      18,
      19,
      20,
      21,
      22,
      23
  };

  // ==========================================================================
  // Clock and DUT nets
  // ==========================================================================

  logic   clk = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  data_t                   enc_data = '0;
  entry_t                  enc_entry;
  entry_t                  dec_entry = '0;
  data_t                   dec_data;
  logic                    dec_corr;
  logic                    dec_ue;

  logic                    ram_rd_en = 1'b0;
  logic   [UOD_BANK_W-1:0] ram_rd_addr = '0;
  word_t                   ram_rd_data;
  logic                    ram_wr_en = 1'b0;
  logic   [UOD_BANK_W-1:0] ram_wr_addr = '0;
  word_t                   ram_wr_data = '0;

  uod_rtab_enc u_enc (
      .rtab_enc_data (enc_data),
      .rtab_enc_entry(enc_entry)
  );

  uod_rtab_dec u_dec (
      .rtab_dec_entry(dec_entry),
      .rtab_dec_data (dec_data),
      .rtab_dec_corr (dec_corr),
      .rtab_dec_ue   (dec_ue)
  );

  uod_ram_1r1w #(
      .DEPTH (WORDS),
      .ADDR_W(UOD_BANK_W),
      .WIDTH (WORD_BITS)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  task automatic tick(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  // ==========================================================================
  // Reference code
  // ==========================================================================

  function automatic entry_t reference_encode(input data_t data);
    logic [4:0] check;
    check = '0;
    for (int i = 0; i < DATA_BITS; i++) begin
      for (int j = 0; j < 5; j++) begin
        if (data[i] && ((DATA_POSITION[i] >> j) & 1)) check[j] ^= 1'b1;
      end
    end
    return {^{check, data}, check, data};
  endfunction

  // Decode by the result table of the specification
  typedef struct {
    bit    corr;
    bit    ue;
    data_t data;
  } result_t;

  function automatic result_t reference_decode(input entry_t entry);
    result_t       result;
    data_t         data = entry[DATA_BITS-1:0];
    logic    [4:0] syndrome = reference_encode(data) [DATA_BITS+:5] ^ entry[DATA_BITS+:5];
    bit            parity = ^entry;
    result.data = data;
    result.corr = 0;
    result.ue   = 0;
    if (!parity && syndrome != 0) begin
      result.ue = 1;
    end else if (parity && syndrome >= 24) begin
      result.ue = 1;
    end else if (parity) begin
      result.corr = 1;
      for (int i = 0; i < DATA_BITS; i++) begin
        if (DATA_POSITION[i] == int'(syndrome)) result.data[i] = ~data[i];
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check_decode(input entry_t entry, input int weight, input data_t data);
    result_t expect_result = reference_decode(entry);
    dec_entry = entry;
    #1;
    if (dec_corr !== expect_result.corr || dec_ue !== expect_result.ue ||
        (!expect_result.ue && dec_data !== expect_result.data))
      fail($sformatf(
           "entry %h: data %h corr %b ue %b, table %h %b %b",
           entry,
           dec_data,
           dec_corr,
           dec_ue,
           expect_result.data,
           expect_result.corr,
           expect_result.ue
           ));
    case (weight)
      0:
      if (dec_corr || dec_ue || dec_data !== data)
        fail($sformatf("clean entry %h not clean", entry));
      1:
      if (!dec_corr || dec_ue || dec_data !== data)
        fail($sformatf("single flip in %h not corrected", entry));
      default: if (!dec_ue || dec_corr) fail($sformatf("double flip in %h not flagged", entry));
    endcase
  endtask

  task automatic test_all_words();
    $display("test: every data word encoded and decoded clean");
    for (int value = 0; value < (1 << DATA_BITS); value++) begin
      enc_data = DATA_BITS'(value);
      #1;
      if (enc_entry !== reference_encode(enc_data))
        fail($sformatf(
             "data %h encoded %h, expected %h", enc_data, enc_entry, reference_encode(enc_data)));
      check_decode(enc_entry, 0, enc_data);
    end
  endtask

  // Random entries are written into a word, flipped there with the RAM hook
  // and read back through the read port.
  task automatic read_port(input int addr, output word_t word);
    tick();
    ram_rd_en   = 1'b1;
    ram_rd_addr = UOD_BANK_W'(addr);
    tick();
    ram_rd_en = 1'b0;
    word = ram_rd_data;
  endtask

  task automatic test_flips();
    int    singles = 0;
    int    doubles = 0;
    word_t clean;
    word_t word;
    $display("test: all single and double flips of random entries through the RAM");
    for (int round = 0; round < RANDOM_ENTRIES; round++) begin
      int    addr = $urandom_range(WORDS - 1);
      int    slot = $urandom_range(ENTRIES - 1);
      data_t data;
      data = (round == 0) ? '0 : (round == 1) ? '1 : DATA_BITS'($urandom);
      enc_data = data;
      #1;
      for (int e = 0; e < ENTRIES; e++)
      clean[e*BITS+:BITS] = reference_encode(DATA_BITS'($urandom));
      clean[slot*BITS+:BITS] = enc_entry;
      for (int first = 0; first < BITS; first++) begin
        u_ram.write_word(addr, clean);
        tick();
        u_ram.flip_bit(addr, slot * BITS + first);
        tick();
        word = u_ram.read_word(addr);
        if (word !== (clean ^ (WORD_BITS'(1) << (slot * BITS + first))))
          fail($sformatf(
               "flip_bit(%0d, %0d) did not flip exactly that bit", addr, slot * BITS + first));
        read_port(addr, word);
        check_decode(word[slot*BITS+:BITS], 1, data);
        singles++;
        for (int second = first + 1; second < BITS; second++) begin
          u_ram.flip_bit(addr, slot * BITS + second);
          read_port(addr, word);
          check_decode(word[slot*BITS+:BITS], 2, data);
          u_ram.flip_bit(addr, slot * BITS + second);
          doubles++;
        end
      end
    end
    if (singles != RANDOM_ENTRIES * BITS || doubles != RANDOM_ENTRIES * BITS * (BITS - 1) / 2)
      fail($sformatf("ran %0d single and %0d double flips", singles, doubles));
    $display("flips: %0d single and %0d double", singles, doubles);
  endtask

  // Port writes and hook writes seen by the other side
  task automatic test_hooks();
    word_t value;
    word_t word;
    $display("test: RAM hooks against the ports");
    for (int addr = 0; addr < WORDS; addr++) begin
      value = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      tick();
      ram_wr_en   = 1'b1;
      ram_wr_addr = UOD_BANK_W'(addr);
      ram_wr_data = value;
      tick();
      ram_wr_en = 1'b0;
      if (u_ram.read_word(addr) !== value)
        fail($sformatf("read_word(%0d) missed a port write", addr));
      value = ~value;
      u_ram.write_word(addr, value);
      read_port(addr, word);
      if (word !== value) fail($sformatf("port read of word %0d missed write_word", addr));
    end
    for (int index = 0; index < WORD_BITS; index++) begin
      value = u_ram.read_word(7);
      u_ram.flip_bit(7, index);
      tick();
      if (u_ram.read_word(7) !== (value ^ (WORD_BITS'(1) << index)))
        fail($sformatf("flip_bit(7, %0d) did not flip exactly that bit", index));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    tick(2);
    test_hooks();
    test_flips();
    test_all_words();
    tick(2);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
