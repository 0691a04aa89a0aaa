// ============================================================================
// uod_datapath_tb.sv : column datapath unit testbench
// ============================================================================

module uod_datapath_tb;

  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_pipe.vh"
  `include "uod_hmatrix.vh"
  `include "uod_regmap.vh"

  localparam int NUM_SINGLES = UOD_CW_W;
  localparam int NUM_DOUBLES = UOD_CW_W * (UOD_CW_W - 1) / 2;
  localparam int MISCORRECT_LIMIT = 1536;
  localparam longint WATCHDOG_CYCLES = 200000;
  localparam int DRAIN_CYCLES = 12;
  localparam longint READ_DUE = UOD_RL - UOD_COL_RD_OFS;
  localparam longint WDATA_DUE = UOD_WL - UOD_COL_RD_OFS;
  localparam longint WRITE_DUE = UOD_COL_WR_OFS - UOD_COL_RD_OFS;
  localparam longint ENCODE_DUE = WRITE_DUE - 1;

  localparam int FWD_WINDOW = UOD_HIST_DEPTH;

  typedef logic [UOD_BANK_W+UOD_ROW_W+UOD_COL_W-1:0] key_t;
  typedef logic [UOD_CW_W-1:0] cw_t;
  typedef logic [UOD_DATA_W-1:0] data_t;
  typedef logic [UOD_HALF_W-1:0] half_t;
  typedef logic [UOD_MARK_W-1:0] mark_t;

  // Halves marked or unknown, bit 0 low and bit 1 high
  localparam mark_t MARK_NONE = 2'b00;
  localparam mark_t MARK_LO = 2'b01;
  localparam mark_t MARK_HI = 2'b10;
  localparam mark_t MARK_BOTH = 2'b11;

  // ==========================================================================
  // Clock, reset and DUT nets
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  logic                   cmd_col_valid_p2 = 1'b0;
  logic  [           1:0] cmd_col_op_p2 = UOD_COP_RD;
  logic  [UOD_BANK_W-1:0] cmd_col_bank_p2 = '0;
  logic  [ UOD_ROW_W-1:0] cmd_col_row_p2 = '0;
  logic  [ UOD_COL_W-1:0] cmd_col_col_p2 = '0;
  logic                   cmd_col_half_p2 = 1'b0;
  logic                   cmd_org_x4 = 1'b0;
  data_t                  host_wdata = '0;
  logic  [UOD_MASK_W-1:0] host_wmask = '0;

  logic                   ecs_col_req = 1'b0;
  logic  [UOD_BANK_W-1:0] ecs_col_bank = '0;
  logic  [ UOD_ROW_W-1:0] ecs_col_row = '0;
  logic  [ UOD_COL_W-1:0] ecs_col_col = '0;
  logic                   rmw_ecs_col_gnt;

  logic                   bist_col_req = 1'b0;
  logic  [UOD_BANK_W-1:0] bist_col_bank = '0;
  logic  [ UOD_COL_W-1:0] bist_col_col = '0;
  logic                   bist_col_rd = 1'b0;
  logic                   bist_col_wr = 1'b0;
  logic  [UOD_BPAT_W-1:0] bist_col_pat = '0;
  logic                   rmw_raw_valid;
  logic  [UOD_BPAT_W-1:0] rmw_raw_pat;

  logic                   reg_ecc_bypass = 1'b0;
  logic                   reg_chk_ovr_en = 1'b0;
  logic  [ UOD_CHK_W-1:0] reg_chk_ovr_val = '0;
  logic                   reg_inj_arm = 1'b0;
  logic                   reg_inj_two = 1'b0;
  logic  [ UOD_CHK_W-1:0] reg_inj_pos0 = '0;
  logic  [ UOD_CHK_W-1:0] reg_inj_pos1 = '0;
  logic                   enc_inj_done;

  logic                   arr_rd_en;
  logic  [UOD_BANK_W-1:0] arr_rd_bank;
  logic  [ UOD_COL_W-1:0] arr_rd_col;
  cw_t                    arr_rd_data;
  logic                   arr_wr_en;
  logic  [UOD_BANK_W-1:0] arr_wr_bank;
  logic  [ UOD_COL_W-1:0] arr_wr_col;
  cw_t                    arr_wr_data;

  logic                   rmw_rd_valid;
  logic  [           1:0] rmw_rd_src;
  logic                   rmw_rd_half;
  logic                   rmw_wr_valid;
  logic  [UOD_BANK_W-1:0] rmw_wr_bank;
  logic  [ UOD_COL_W-1:0] rmw_wr_col;
  data_t                  rmw_wr_data;
  mark_t                  rmw_wr_mark;
  logic                   rmw_wr_host;

  logic                   dec_res_valid;
  logic  [           1:0] dec_res_src;
  data_t                  dec_res_data;
  logic                   dec_res_corr;
  logic                   dec_res_ue;
  mark_t                  dec_res_unk;
  logic                   dec_res_qmark;
  logic  [ UOD_ROW_W-1:0] rmw_wr_row;
  logic  [UOD_BANK_W-1:0] rmw_log_bank;
  logic  [ UOD_ROW_W-1:0] rmw_log_row;
  logic  [ UOD_COL_W-1:0] rmw_log_col;
  logic                   rmw_log_fwd;
  logic                   host_rvalid;
  data_t                  host_rdata;
  logic                   host_rcorr;
  logic                   host_rue;
  logic  [ UOD_CHK_W-1:0] dec_last_syn;
  logic  [ UOD_CHK_W-1:0] dec_last_chk;
  logic                   dec_last_corr;
  logic                   dec_last_ue;
  logic  [ UOD_CHK_W-1:0] dec_res_chk;
  logic  [ UOD_CHK_W-1:0] dec_res_syn;

  logic  [ UOD_CHK_W-1:0] enc_wr_exp_syn;
  logic                   enc_wr_skip;
  logic                   chk_test_wr = 1'b0;
  logic                   chk_test_rd = 1'b0;
  logic  [UOD_CWPOS_W-1:0] chk_tpos = '0;
  logic                   chk_wr_fail;
  logic                   chk_rd_fail;

  // ECC register group, which drives the injection inputs while
  // reg_file_on is set
  logic                   reg_file_on = 1'b0;
  logic                   reg_write = 1'b0;
  logic  [           7:0] reg_addr = UOD_REG_ECC_CTL;
  logic  [           7:0] reg_wdata = '0;
  logic  [           7:0] reg_ecc_rdata;
  logic                   file_inj_arm;
  logic                   file_inj_two;
  logic  [ UOD_CHK_W-1:0] file_inj_pos0;
  logic  [ UOD_CHK_W-1:0] file_inj_pos1;
  logic                   file_ecc_bypass;
  logic                   file_chk_ovr_en;
  logic  [ UOD_CHK_W-1:0] file_chk_ovr_val;
  logic                   file_chk_test_wr;
  logic                   file_chk_test_rd;
  logic  [ UOD_CHK_W-1:0] file_chk_tpos;

  // Errant-address log, with no row lane traffic and no repair
  logic                   reg_log_clr = 1'b0;
  logic  [           3:0] reg_log_idx = '0;
  logic  [          63:0] log_entry;
  logic  [          15:0] log_events;
  logic  [          15:0] log_lost;
  logic  [          15:0] log_missed;

  uod_rmw u_rmw (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_col_valid_p2(cmd_col_valid_p2),
      .cmd_col_op_p2   (cmd_col_op_p2),
      .cmd_col_bank_p2 (cmd_col_bank_p2),
      .cmd_col_row_p2  (cmd_col_row_p2),
      .cmd_col_col_p2  (cmd_col_col_p2),
      .cmd_col_half_p2 (cmd_col_half_p2),
      .cmd_org_x4      (cmd_org_x4),
      .host_wdata      (host_wdata),
      .host_wmask      (host_wmask),
      .dec_res_valid   (dec_res_valid),
      .dec_res_src     (dec_res_src),
      .dec_res_data    (dec_res_data),
      .dec_res_corr    (dec_res_corr),
      .dec_res_ue      (dec_res_ue),
      .dec_res_unk     (dec_res_unk),
      .ecs_col_req     (ecs_col_req),
      .ecs_col_bank    (ecs_col_bank),
      .ecs_col_row     (ecs_col_row),
      .ecs_col_col     (ecs_col_col),
      .rmw_ecs_col_gnt (rmw_ecs_col_gnt),
      .bist_col_req    (bist_col_req),
      .bist_col_bank   (bist_col_bank),
      .bist_col_col    (bist_col_col),
      .bist_col_rd     (bist_col_rd),
      .bist_col_wr     (bist_col_wr),
      .bist_col_pat    (bist_col_pat),
      .reg_ecc_bypass  (reg_ecc_bypass),
      .arr_rd_en       (arr_rd_en),
      .arr_rd_bank     (arr_rd_bank),
      .arr_rd_col      (arr_rd_col),
      .rmw_rd_valid    (rmw_rd_valid),
      .rmw_rd_src      (rmw_rd_src),
      .rmw_rd_half     (rmw_rd_half),
      .rmw_wr_valid    (rmw_wr_valid),
      .rmw_wr_bank     (rmw_wr_bank),
      .rmw_wr_col      (rmw_wr_col),
      .rmw_wr_data     (rmw_wr_data),
      .rmw_wr_mark     (rmw_wr_mark),
      .rmw_wr_host     (rmw_wr_host),
      .rmw_wr_row      (rmw_wr_row),
      .rmw_raw_valid   (rmw_raw_valid),
      .rmw_raw_pat     (rmw_raw_pat),
      .rmw_log_bank    (rmw_log_bank),
      .rmw_log_row     (rmw_log_row),
      .rmw_log_col     (rmw_log_col),
      .rmw_log_fwd     (rmw_log_fwd)
  );

  uod_dec u_dec (
      .clk           (clk),
      .rst_n         (rst_n),
      .rmw_rd_valid  (rmw_rd_valid),
      .rmw_rd_src    (rmw_rd_src),
      .rmw_rd_half   (rmw_rd_half),
      .arr_rd_data   (arr_rd_data),
      .cmd_org_x4    (cmd_org_x4),
      .reg_ecc_bypass(reg_ecc_bypass),
      .host_rvalid   (host_rvalid),
      .host_rdata    (host_rdata),
      .host_rcorr    (host_rcorr),
      .host_rue      (host_rue),
      .dec_res_valid (dec_res_valid),
      .dec_res_src   (dec_res_src),
      .dec_res_data  (dec_res_data),
      .dec_res_corr  (dec_res_corr),
      .dec_res_ue    (dec_res_ue),
      .dec_res_unk   (dec_res_unk),
      .dec_res_chk   (dec_res_chk),
      .dec_res_syn   (dec_res_syn),
      .dec_res_qmark (dec_res_qmark),
      .dec_last_syn  (dec_last_syn),
      .dec_last_chk  (dec_last_chk),
      .dec_last_corr (dec_last_corr),
      .dec_last_ue   (dec_last_ue)
  );

  uod_enc u_enc (
      .clk            (clk),
      .rst_n          (rst_n),
      .rmw_wr_valid   (rmw_wr_valid),
      .rmw_wr_bank    (rmw_wr_bank),
      .rmw_wr_col     (rmw_wr_col),
      .rmw_wr_data    (rmw_wr_data),
      .rmw_wr_mark    (rmw_wr_mark),
      .rmw_wr_host    (rmw_wr_host),
      .rmw_raw_valid  (rmw_raw_valid),
      .rmw_raw_pat    (rmw_raw_pat),
      .reg_chk_ovr_en (reg_chk_ovr_en),
      .reg_chk_ovr_val(reg_chk_ovr_val),
      .reg_inj_arm    (reg_file_on ? file_inj_arm : reg_inj_arm),
      .reg_inj_two    (reg_file_on ? file_inj_two : reg_inj_two),
      .reg_inj_pos0   (reg_file_on ? file_inj_pos0 : reg_inj_pos0),
      .reg_inj_pos1   (reg_file_on ? file_inj_pos1 : reg_inj_pos1),
      .enc_inj_done   (enc_inj_done),
      .arr_wr_en      (arr_wr_en),
      .arr_wr_bank    (arr_wr_bank),
      .arr_wr_col     (arr_wr_col),
      .arr_wr_data    (arr_wr_data),
      .enc_wr_exp_syn (enc_wr_exp_syn),
      .enc_wr_skip    (enc_wr_skip)
  );

  uod_reg_ecc u_reg_ecc (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_write      (reg_write),
      .reg_read       (1'b0),
      .reg_addr       (reg_addr),
      .reg_wdata      (reg_wdata),
      .reg_ecc_bypass (file_ecc_bypass),
      .reg_chk_ovr_en (file_chk_ovr_en),
      .reg_chk_ovr_val(file_chk_ovr_val),
      .reg_inj_arm    (file_inj_arm),
      .reg_inj_two    (file_inj_two),
      .reg_inj_pos0   (file_inj_pos0),
      .reg_inj_pos1   (file_inj_pos1),
      .reg_chk_test_wr(file_chk_test_wr),
      .reg_chk_test_rd(file_chk_test_rd),
      .reg_chk_tpos   (file_chk_tpos),
      .enc_inj_done   (enc_inj_done),
      .dec_last_syn   (dec_last_syn),
      .dec_last_chk   (dec_last_chk),
      .dec_last_corr  (dec_last_corr),
      .dec_last_ue    (dec_last_ue),
      .chk_wr_fail    (chk_wr_fail),
      .chk_rd_fail    (chk_rd_fail),
      .reg_ecc_rdata  (reg_ecc_rdata)
  );

  // Tree checkers, wired as at the top level
  uod_eccchk u_chk_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .chk_valid   (arr_wr_en),
      .chk_skip    (enc_wr_skip),
      .chk_cw      (arr_wr_data),
      .chk_exp_en  (1'b1),
      .chk_exp_syn (enc_wr_exp_syn),
      .chk_test_en (chk_test_wr),
      .chk_test_pos(chk_tpos),
      .chk_fail    (chk_wr_fail)
  );

  uod_eccchk u_chk_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .chk_valid   (dec_res_valid),
      .chk_skip    (1'b0),
      .chk_cw      ({dec_res_chk, dec_res_data}),
      .chk_exp_en  (dec_res_ue),
      .chk_exp_syn (dec_res_syn),
      .chk_test_en (chk_test_rd),
      .chk_test_pos(chk_tpos),
      .chk_fail    (chk_rd_fail)
  );

  uod_log u_log (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_res_valid    (dec_res_valid),
      .dec_res_src      (dec_res_src),
      .dec_res_corr     (dec_res_corr),
      .dec_res_ue       (dec_res_ue),
      .dec_res_qmark    (dec_res_qmark),
      .dec_res_syn      (dec_res_syn),
      .rmw_log_bank     (rmw_log_bank),
      .rmw_log_row      (rmw_log_row),
      .rmw_log_col      (rmw_log_col),
      .rmw_log_fwd      (rmw_log_fwd),
      .rmw_wr_valid     (rmw_wr_valid),
      .rmw_wr_bank      (rmw_wr_bank),
      .rmw_wr_row       (rmw_wr_row),
      .rmw_wr_col       (rmw_wr_col),
      .arr_a_valid      (1'b0),
      .arr_a_op         (UOD_AOP_ACT),
      .arr_a_bank       (5'd0),
      .arr_a_prow       (18'd0),
      .arr_b_valid      (1'b0),
      .arr_b_op         (UOD_AOP_ACT),
      .arr_b_bank       (5'd0),
      .arr_b_prow       (18'd0),
      .row_log_ret_valid(1'b0),
      .row_log_ret_bank (5'd0),
      .row_log_ret_row  (17'd0),
      .row_log_ret_tag  (5'd0),
      .row_log_rel_valid(1'b0),
      .row_log_rel_bank (5'd0),
      .row_log_rel_mask (4'd0),
      .row_log_rel_rows (68'd0),
      .reg_log_en       (1'b1),
      .reg_log_clr      (reg_log_clr),
      .reg_log_idx      (reg_log_idx),
      .log_entry        (log_entry),
      .log_events       (log_events),
      .log_lost         (log_lost),
      .log_missed       (log_missed)
  );

  // ==========================================================================
  // Array model
  // ==========================================================================

  cw_t                  array_mem[        key_t];
  logic [UOD_ROW_W-1:0] open_row [UOD_NUM_BANKS];

  function automatic key_t key_of(input int bank, input int col);
    return {bank[UOD_BANK_W-1:0], open_row[bank], col[UOD_COL_W-1:0]};
  endfunction

  function automatic cw_t array_get(input key_t key);
    return array_mem.exists(key) ? array_mem[key] : '0;
  endfunction

  // Qualified half mark of every codeword the array returns, in read order
  bit read_qmark_q[$];

  // A read and a write of one codeword in the same cycle return the old data.
  always @(posedge clk) begin
    arr_rd_data <= arr_rd_en ? array_get(key_of(int'(arr_rd_bank), int'(arr_rd_col))) : 'x;
    if (rst_n && arr_rd_en) begin
      read_qmark_q.push_back(qualified_mark(array_get(key_of(int'(arr_rd_bank), int'(arr_rd_col)))));
    end
    if (arr_wr_en) begin
      array_mem[key_of(int'(arr_wr_bank), int'(arr_wr_col))] = arr_wr_data;
    end
  end

  // ==========================================================================
  // Reference model of the code
  // ==========================================================================

  // Organization of the model, x4 when set
  bit model_x4 = 1'b0;

  function automatic logic [UOD_CHK_W-1:0] column(input int pos);
    return UOD_H_COLS[pos*UOD_CHK_W+:UOD_CHK_W];
  endfunction

  function automatic logic [UOD_CHK_W-1:0] model_syndrome(input cw_t codeword);
    logic [UOD_CHK_W-1:0] result = '0;
    for (int pos = 0; pos < UOD_CW_W; pos++) begin
      if (codeword[pos]) result ^= column(pos);
    end
    return result;
  endfunction

  function automatic logic [UOD_CHK_W-1:0] mark_syndrome(input mark_t mark);
    case (mark)
      MARK_LO:   return UOD_MARK_LO_SYN;
      MARK_HI:   return UOD_MARK_HI_SYN;
      MARK_BOTH: return UOD_POISON_SYN;
      default:   return '0;
    endcase
  endfunction

  function automatic cw_t model_encode(input data_t data, input mark_t mark);
    cw_t codeword = {{UOD_CHK_W{1'b0}}, data};
    codeword[UOD_CW_W-1:UOD_DATA_W] = model_syndrome(codeword) ^ mark_syndrome(mark);
    return codeword;
  endfunction

  // Position the decoder flips, -1 for a clean or uncorrectable codeword
  function automatic int model_flip(input logic [UOD_CHK_W-1:0] syndrome);
    if (syndrome == '0) return -1;
    for (int pos = 0; pos < UOD_CW_W; pos++) begin
      if (column(pos) == syndrome) return pos;
    end
    return -1;
  endfunction

  function automatic half_t low_of(input data_t data);
    return data[UOD_HALF_W-1:0];
  endfunction

  function automatic half_t high_of(input data_t data);
    return data[UOD_DATA_W-1:UOD_HALF_W];
  endfunction

  function automatic half_t half_of(input cw_t codeword, input bit half);
    return half ? codeword[UOD_DATA_W-1:UOD_HALF_W] : codeword[UOD_HALF_W-1:0];
  endfunction

  typedef struct {
    data_t                corrected;
    data_t                raw;
    logic                 corr;
    logic                 ue;
    mark_t                unk;
    logic [UOD_CHK_W-1:0] syn;
  } decoded_t;

  function automatic decoded_t model_decode(input cw_t codeword);
    decoded_t result;
    int       flip;
    result.syn       = model_syndrome(codeword);
    result.raw       = codeword[UOD_DATA_W-1:0];
    result.corrected = result.raw;
    flip             = model_flip(result.syn);
    result.corr      = flip >= 0;
    result.ue        = (result.syn != '0) && flip < 0;
    if (flip >= 0 && flip < UOD_DATA_W) result.corrected[flip] = ~result.corrected[flip];
    // A half mark needs x4 and the fill in its own half
    if (!result.ue) result.unk = MARK_NONE;
    else if (model_x4 && result.syn == UOD_MARK_LO_SYN && low_of(result.raw) == UOD_HALF_FILL)
      result.unk = MARK_LO;
    else if (model_x4 && result.syn == UOD_MARK_HI_SYN && high_of(result.raw) == UOD_HALF_FILL)
      result.unk = MARK_HI;
    else result.unk = MARK_BOTH;
    return result;
  endfunction

  // A one-half mark is an uncorrectable result with one half known
  function automatic bit qualified_mark(input cw_t codeword);
    decoded_t decoded = model_decode(codeword);
    return decoded.ue && (decoded.unk == MARK_LO || decoded.unk == MARK_HI);
  endfunction

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================

  typedef struct {
    longint               due;
    data_t                data;
    logic                 corr;
    logic                 ue;
    logic [UOD_CHK_W-1:0] syn;
    logic [UOD_CHK_W-1:0] chk;
  } read_exp_t;

  typedef struct {
    longint               due;
    key_t                 key;
    cw_t                  codeword;
    bit                   altered;
    bit                   raw;
    logic [UOD_ROW_W-1:0] row;
  } write_exp_t;

  // Codeword that the array returns for a march read
  typedef struct {
    longint due;
    cw_t    codeword;
  } raw_read_t;

  // Log address of a decoded read, with the forwarding flag of a write on the
  // masked-write path
  typedef struct {
    logic [UOD_BANK_W-1:0] bank;
    logic [UOD_ROW_W-1:0]  row;
    logic [UOD_COL_W-1:0]  col;
    bit                    fwd;
  } log_exp_t;

  typedef struct {
    int  bank;
    int  col;
    bit  stale;
    cw_t read_cw;
  } ecs_req_t;

  // Data as written, fill included, and mark of a write before test modes,
  // as a later write to the codeword within the forwarding window takes them
  typedef struct {
    longint cycle;
    data_t  data;
    mark_t  mark;
  } fwd_t;

  cw_t                                    ref_cw                [key_t];
  longint                                 last_write            [key_t];
  fwd_t                                   fwd_last              [key_t];
  read_exp_t                              read_q                [    $];
  write_exp_t                             write_q               [    $];
  read_exp_t                              ecs_res_q             [    $];
  ecs_req_t                               ecs_q                 [    $];
  logic       [UOD_DATA_W+UOD_MASK_W-1:0] wdata_sched           [longint];
  longint                                 inj_done_due          [    $];
  log_exp_t                               log_sched             [longint];
  int                                     log_checks = 0;
  int                                     log_fwd_seen = 0;
  int                                     log_qmark_seen = 0;

  longint                                 cycle = 0;
  int                                     errors = 0;
  int                                     checks = 0;
  bit                                     model_bypass = 1'b0;
  bit                                     model_ovr = 1'b0;
  bit                                     model_ovr_once = 1'b0;
  longint                                 ovr_clear_at = -1;
  bit                                     model_inj = 1'b0;
  int                                     ecs_grants = 0;

  // Tree checker pulses due in the next cycle, and the pulses seen
  bit                                     write_altered = 1'b0;
  bit                                     wr_fail_due = 1'b0;
  bit                                     rd_fail_due = 1'b0;
  int                                     wr_fail_seen = 0;
  int                                     rd_fail_seen = 0;
  int                                     ecs_writebacks = 0;

  // March ops and what the host side saw of them
  read_exp_t                              march_res_q           [    $];
  raw_read_t                              march_raw_q           [    $];
  int                                     march_reads = 0;
  int                                     march_writes = 0;
  int                                     march_flagged = 0;
  int                                     march_codes           [4] = '{0, 0, 0, 0};
  logic       [  2*UOD_CHK_W+1:0]         capture_seen = '0;
  bit                                     raw_prev = 1'b0;

  // Per-phase counts of what the decoder reported on the host port
  string                                  phase = "reset";
  int                                     host_reads = 0;
  int                                     host_corr = 0;
  int                                     host_ue = 0;

  function automatic cw_t ref_get(input key_t key);
    return ref_cw.exists(key) ? ref_cw[key] : '0;
  endfunction

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d, %s test: %s", cycle, phase, message);
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================

  always @(posedge clk) begin : monitor
    read_exp_t  expected;
    write_exp_t expected_write;
    if (!rst_n) begin
      if (arr_wr_en || host_rvalid || dec_res_valid || enc_inj_done) fail("activity during reset");
      if (chk_wr_fail || chk_rd_fail) fail("tree checker pulse during reset");
      wr_fail_due = 1'b0;
      rd_fail_due = 1'b0;
      ecs_col_req <= 1'b0;
      capture_seen = '0;
      raw_prev = 1'b0;
    end else begin
      // Host reads
      if (host_rvalid) begin
        host_reads++;
        host_corr += host_rcorr;
        host_ue += host_rue;
        if (read_q.size() == 0 || read_q[0].due != cycle) begin
          fail("unexpected host read result");
        end else begin
          expected = read_q.pop_front();
          checks++;
          if (host_rdata !== expected.data || host_rcorr !== expected.corr ||
              host_rue !== expected.ue) begin
            fail($sformatf(
                 "host read %h corr %b ue %b, expected %h corr %b ue %b",
                 host_rdata,
                 host_rcorr,
                 host_rue,
                 expected.data,
                 expected.corr,
                 expected.ue
                 ));
          end
          if (dec_last_syn !== expected.syn || dec_last_chk !== expected.chk ||
              dec_last_corr !== expected.corr || dec_last_ue !== expected.ue) begin
            fail($sformatf(
                 "last read capture syn %h chk %h, expected syn %h chk %h",
                 dec_last_syn,
                 dec_last_chk,
                 expected.syn,
                 expected.chk
                 ));
          end
        end
      end
      if (read_q.size() != 0 && read_q[0].due <= cycle && !host_rvalid) begin
        fail("host read result missing");
        void'(read_q.pop_front());
      end

      // Capture registers load with host reads only
      if (host_rvalid) begin
        capture_seen = {dec_last_syn, dec_last_chk, dec_last_corr, dec_last_ue};
      end else if ({dec_last_syn, dec_last_chk, dec_last_corr, dec_last_ue} !== capture_seen) begin
        fail("capture registers changed without a host read");
      end

      // Array writes
      if (arr_wr_en) begin
        if (write_q.size() == 0 || write_q[0].due != cycle) begin
          fail($sformatf("unexpected array write to bank %0d col %0d", arr_wr_bank, arr_wr_col));
        end else begin
          expected_write = write_q.pop_front();
          write_altered  = expected_write.altered;
          checks++;
          if (key_of(
                  int'(arr_wr_bank), int'(arr_wr_col)
              ) !== expected_write.key || arr_wr_data !== expected_write.codeword) begin
            fail($sformatf(
                 "array write %h to key %h, expected %h to key %h",
                 arr_wr_data,
                 key_of(
                     int'(arr_wr_bank), int'(arr_wr_col)
                 ),
                 expected_write.codeword,
                 expected_write.key
                 ));
          end
        end
      end
      if (write_q.size() != 0 && write_q[0].due <= cycle && !arr_wr_en) begin
        fail("array write missing");
        void'(write_q.pop_front());
      end

      // Row of the write at the merge stage, one cycle before the array
      if (rmw_wr_valid) begin
        if (write_q.size() == 0 || write_q[0].due != cycle + 1) begin
          fail("merge-stage write without an expected array write");
        end else if (write_q[0].raw) begin
          fail("merged write in the slot of a raw march write");
        end else if (rmw_wr_row !== write_q[0].row) begin
          fail($sformatf("write row %0d, expected %0d", rmw_wr_row, write_q[0].row));
        end
      end

      // Raw march writes stay out of the write history and the log
      if (rmw_raw_valid) begin
        if (write_q.size() == 0 || write_q[0].due != cycle + 1 || !write_q[0].raw) begin
          fail("raw write at the merge stage without an expected raw write");
        end
      end
      if (raw_prev && u_rmw.hist_valid[0]) fail("raw write entered the write history");
      raw_prev = rmw_raw_valid;

      // Array data of march reads
      if (march_raw_q.size() != 0 && march_raw_q[0].due == cycle) begin
        raw_read_t raw_read;
        raw_read = march_raw_q.pop_front();
        checks++;
        if (arr_rd_data !== raw_read.codeword) begin
          fail($sformatf("march read returned %h, expected %h", arr_rd_data, raw_read.codeword));
        end
      end

      // Self-test results reach the result bus alone, never the log address
      // check, and carry no forwarding flag
      if (dec_res_valid && dec_res_src == UOD_SRC_BIST) begin
        bit expected_qmark;
        if (march_res_q.size() == 0 || march_res_q[0].due != cycle ||
            read_qmark_q.size() == 0) begin
          fail("unexpected self-test result");
        end else begin
          expected = march_res_q.pop_front();
          expected_qmark = read_qmark_q.pop_front();
          checks++;
          if (dec_res_data !== expected.data || dec_res_corr !== expected.corr ||
              dec_res_ue !== expected.ue || dec_res_qmark !== expected_qmark || rmw_log_fwd) begin
            fail($sformatf(
                 "self-test result %h corr %b ue %b qmark %b fwd %b, expected %h %b %b %b 0",
                 dec_res_data,
                 dec_res_corr,
                 dec_res_ue,
                 dec_res_qmark,
                 rmw_log_fwd,
                 expected.data,
                 expected.corr,
                 expected.ue,
                 expected_qmark
                 ));
          end
        end
      end else if (dec_res_valid) begin
        log_exp_t expected_log;
        bit       expected_qmark;
        if (!log_sched.exists(cycle) || read_qmark_q.size() == 0) begin
          fail("decoder result without an expected log address");
        end else begin
          expected_log = log_sched[cycle];
          expected_qmark = read_qmark_q.pop_front();
          log_sched.delete(cycle);
          log_checks++;
          log_fwd_seen += rmw_log_fwd;
          log_qmark_seen += dec_res_qmark;
          if (rmw_log_bank !== expected_log.bank || rmw_log_row !== expected_log.row ||
              rmw_log_col !== expected_log.col || rmw_log_fwd !== expected_log.fwd ||
              dec_res_qmark !== expected_qmark) begin
            fail($sformatf(
                 "log bank %0d row %0d col %0d fwd %b qmark %b, expected %0d %0d %0d %b %b",
                 rmw_log_bank,
                 rmw_log_row,
                 rmw_log_col,
                 rmw_log_fwd,
                 dec_res_qmark,
                 expected_log.bank,
                 expected_log.row,
                 expected_log.col,
                 expected_log.fwd,
                 expected_qmark
                 ));
          end
        end
      end else if (rmw_log_fwd || dec_res_qmark) begin
        fail("forwarding flag or half mark without a decoder result");
      end
      if (log_sched.exists(cycle) && !dec_res_valid) begin
        fail("decoder result missing for an expected log address");
        log_sched.delete(cycle);
      end

      // Tree checkers. The checker test inverts one bit of every checked
      // codeword, and nothing else may raise a pulse.
      if (chk_wr_fail !== wr_fail_due || chk_rd_fail !== rd_fail_due) begin
        fail($sformatf("tree checker pulses write %b read %b, expected %b %b", chk_wr_fail,
                       chk_rd_fail, wr_fail_due, rd_fail_due));
      end
      wr_fail_seen += chk_wr_fail;
      rd_fail_seen += chk_rd_fail;
      wr_fail_due = arr_wr_en && !write_altered && chk_test_wr && int'(chk_tpos) < UOD_CW_W;
      rd_fail_due = dec_res_valid && chk_test_rd && int'(chk_tpos) < UOD_CW_W;
      write_altered = 1'b0;

      // ECS results
      if (dec_res_valid && dec_res_src == UOD_SRC_ECS) begin
        if (ecs_res_q.size() == 0 || ecs_res_q[0].due != cycle) begin
          fail("unexpected ECS result");
        end else begin
          expected = ecs_res_q.pop_front();
          checks++;
          if (dec_res_data !== expected.data || dec_res_corr !== expected.corr ||
              dec_res_ue !== expected.ue) begin
            fail($sformatf(
                 "ECS result %h corr %b ue %b, expected %h corr %b ue %b",
                 dec_res_data,
                 dec_res_corr,
                 dec_res_ue,
                 expected.data,
                 expected.corr,
                 expected.ue
                 ));
          end
        end
      end

      // Injection pulses
      if (enc_inj_done) begin
        if (inj_done_due.size() == 0 || inj_done_due[0] != cycle) fail("unexpected injection");
        else void'(inj_done_due.pop_front());
        if (!reg_file_on) reg_inj_arm <= 1'b0;
      end
      if (inj_done_due.size() != 0 && inj_done_due[0] < cycle) begin
        fail("injection pulse missing");
        void'(inj_done_due.pop_front());
      end
      if (cycle == ovr_clear_at) reg_chk_ovr_en <= 1'b0;

      // ECS grants
      if (rmw_ecs_col_gnt && cmd_col_valid_p2) fail("ECS granted in a host slot");
      if (rmw_ecs_col_gnt && bist_col_req) fail("ECS granted in the cycle of a march op");
      if (ecs_col_req && !cmd_col_valid_p2 && !bist_col_req && !rmw_ecs_col_gnt)
        fail("free slot not granted to ECS");
      if (march_res_q.size() != 0 && march_res_q[0].due < cycle) begin
        fail("self-test result missing");
        void'(march_res_q.pop_front());
      end
      if (rmw_ecs_col_gnt) begin
        if (ecs_q.size() == 0) fail("grant without a request");
        else ecs_granted(ecs_q.pop_front());
      end
      if (ecs_q.size() != 0) begin
        ecs_col_req  <= 1'b1;
        ecs_col_bank <= ecs_q[0].bank[UOD_BANK_W-1:0];
        ecs_col_row  <= open_row[ecs_q[0].bank];
        ecs_col_col  <= ecs_q[0].col[UOD_COL_W-1:0];
      end else begin
        ecs_col_req <= 1'b0;
      end
    end
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Expected result and write-back of a granted ECS read
  function automatic void ecs_granted(input ecs_req_t request);
    key_t      key = key_of(request.bank, request.col);
    cw_t       current = request.stale ? request.read_cw : ref_get(key);
    decoded_t  decoded = model_decode(current);
    read_exp_t result;
    ecs_grants++;
    result.due  = cycle + 3;
    result.data = decoded.corrected;
    result.corr = decoded.corr;
    result.ue   = decoded.ue;
    result.syn  = decoded.syn;
    result.chk  = current[UOD_CW_W-1:UOD_DATA_W];
    ecs_res_q.push_back(result);
    log_sched[result.due] = '{bank: ecs_col_bank, row: ecs_col_row, col: ecs_col_col, fwd: 1'b0};
    if (!request.stale && decoded.corr && !decoded.ue && !model_bypass) begin
      write_exp_t write;
      write.due      = cycle + 4;
      write.key      = key;
      write.codeword = model_encode(decoded.corrected, MARK_NONE);
      write.altered  = 1'b0;
      write.row      = ecs_col_row;
      write_q.push_back(write);
      ref_cw[key]   = write.codeword;
      fwd_last[key] = '{cycle: cycle, data: decoded.corrected, mark: MARK_NONE};
      ecs_writebacks++;
    end
  endfunction

  // Write data lane, random when no write is due
  always @(negedge clk) begin
    if (wdata_sched.exists(cycle)) begin
      {host_wmask, host_wdata} = wdata_sched[cycle];
      wdata_sched.delete(cycle);
    end else begin
      host_wdata = random_data();
      host_wmask = 16'($urandom);
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic data_t random_data();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic data_t merge(input data_t old_data, input data_t new_data,
                                  input logic [UOD_MASK_W-1:0] keep);
    data_t result = new_data;
    for (int byte_index = 0; byte_index < UOD_MASK_W; byte_index++) begin
      if (keep[byte_index]) result[byte_index*8+:8] = old_data[byte_index*8+:8];
    end
    return result;
  endfunction

  // One idle cycle on the command lane
  task automatic idle(input int count = 1);
    repeat (count) begin
      @(negedge clk);
      cmd_col_valid_p2 = 1'b0;
      bist_col_req     = 1'b0;
    end
  endtask

  // Backdoor write into the array and the model
  function automatic void plant(input int bank, input int col, input cw_t codeword);
    key_t key = key_of(bank, col);
    if (last_write.exists(key) && cycle - last_write[key] < 6) fail("plant over a write in flight");
    array_mem[key] = codeword;
    ref_cw[key]    = codeword;
  endfunction

  function automatic bit can_read(input key_t key);
    return !last_write.exists(key) || cycle - last_write[key] > WRITE_DUE;
  endfunction

  // Keep mask of a host write, 1 keeps the old byte
  function automatic logic [UOD_MASK_W-1:0] keep_of(input logic [1:0] op, input bit half,
                                                    input logic [UOD_MASK_W-1:0] mask);
    logic [UOD_HALF_MASK_W-1:0] own;
    if (!model_x4) return op == UOD_COP_WRM ? mask : '0;
    own = op == UOD_COP_WRM ? mask[UOD_HALF_MASK_W-1:0] : '0;
    return half ? {own, {UOD_HALF_MASK_W{1'b1}}} : {{UOD_HALF_MASK_W{1'b1}}, own};
  endfunction

  // New bytes at their place in the codeword
  function automatic data_t placed_of(input bit half, input data_t data);
    if (!model_x4) return data;
    return half ? {data[UOD_HALF_W-1:0], half_t'(0)} : {half_t'(0), data[UOD_HALF_W-1:0]};
  endfunction

  // Mark of a write. x4 marks the unknown halves that keep a byte, and x8
  // poisons the whole codeword when any unknown byte is kept.
  function automatic mark_t mark_of_write(input mark_t old_unk, input logic [UOD_MASK_W-1:0] keep);
    mark_t kept = {|keep[UOD_MASK_W-1:UOD_HALF_MASK_W], |keep[UOD_HALF_MASK_W-1:0]};
    if (model_x4) return old_unk & kept;
    return (old_unk & kept) != MARK_NONE ? MARK_BOTH : MARK_NONE;
  endfunction

  // Data as written, with the fill over the half of a one-half mark
  function automatic data_t filled(input data_t merged, input mark_t mark);
    data_t result = merged;
    if (mark == MARK_LO) result[UOD_HALF_W-1:0] = UOD_HALF_FILL;
    if (mark == MARK_HI) result[UOD_DATA_W-1:UOD_HALF_W] = UOD_HALF_FILL;
    return result;
  endfunction

  // Old data and unknown halves that a write issued now merges with
  function automatic void old_of(input key_t key, output data_t data, output mark_t unk);
    decoded_t old;
    if (fwd_last.exists(key) && cycle - fwd_last[key].cycle <= FWD_WINDOW) begin
      data = fwd_last[key].data;
      unk  = fwd_last[key].mark;
    end else begin
      old  = model_decode(ref_get(key));
      data = old.corrected;
      unk  = old.unk;
    end
  endfunction

  // Host column command in this cycle, with its expected outcome. half is the
  // addressed half in x4, and in x8 it only drives the unused half bit.
  task automatic issue(input logic [1:0] op, input int bank, input int col, input data_t data,
                       input logic [UOD_MASK_W-1:0] mask, input bit half = 1'b0);
    key_t     key;
    cw_t      codeword;
    decoded_t old;
    key              = key_of(bank, col);
    bist_col_req     = 1'b0;
    cmd_col_valid_p2 = 1'b1;
    cmd_col_op_p2    = op;
    cmd_col_bank_p2  = bank[UOD_BANK_W-1:0];
    cmd_col_row_p2   = open_row[bank];
    cmd_col_col_p2   = col[UOD_COL_W-1:0];
    cmd_col_half_p2  = half;
    codeword         = ref_get(key);
    old              = model_decode(codeword);
    if (op == UOD_COP_RD) begin
      read_exp_t expected;
      data_t     port;
      if (!can_read(key)) fail("testbench issued a read inside the write-to-read window");
      port = model_bypass ? old.raw : old.corrected;
      expected.due = cycle + READ_DUE;
      expected.data = !model_x4 ? port
                    : {half_t'(0), half ? port[UOD_DATA_W-1:UOD_HALF_W] : port[UOD_HALF_W-1:0]};
      expected.corr = old.corr;
      expected.ue = model_x4 ? old.unk[half] : old.ue;
      expected.syn = old.syn;
      expected.chk = codeword[UOD_CW_W-1:UOD_DATA_W];
      read_q.push_back(expected);
      log_sched[cycle+READ_DUE] = '{bank: cmd_col_bank_p2, row: cmd_col_row_p2,
                                    col: cmd_col_col_p2, fwd: 1'b0};
    end else begin
      write_exp_t                  write;
      data_t                       old_data;
      mark_t                       old_unk;
      data_t                       merged;
      mark_t                       mark;
      logic       [UOD_MASK_W-1:0] keep;
      data_t                       bus_data = data;
      logic       [UOD_MASK_W-1:0] bus_mask = mask;
      if (model_x4) begin
        bus_data[UOD_DATA_W-1:UOD_HALF_W] = half_t'({$urandom, $urandom});
        bus_mask[UOD_MASK_W-1:UOD_HALF_MASK_W] = UOD_HALF_MASK_W'($urandom);
      end
      wdata_sched[cycle+WDATA_DUE] = {bus_mask, bus_data};
      keep = keep_of(op, half, mask);
      if (model_x4 || op == UOD_COP_WRM) begin
        log_sched[cycle+READ_DUE] = '{
            bank: cmd_col_bank_p2,
            row: cmd_col_row_p2,
            col: cmd_col_col_p2,
            fwd: fwd_last.exists(key) && cycle - fwd_last[key].cycle <= FWD_WINDOW
        };
      end
      old_of(key, old_data, old_unk);
      merged         = merge(old_data, placed_of(half, data), keep);
      mark           = mark_of_write(old_unk, keep);
      merged         = filled(merged, mark);
      write.due      = cycle + WRITE_DUE;
      write.key      = key;
      write.codeword = model_encode(merged, mark);
      write.altered  = model_ovr || model_ovr_once || model_inj;
      write.row      = open_row[bank];
      if (model_ovr || model_ovr_once) write.codeword[UOD_CW_W-1:UOD_DATA_W] = reg_chk_ovr_val;
      model_ovr_once = 1'b0;
      if (model_inj) begin
        if (int'(reg_inj_pos0) < UOD_CW_W)
          write.codeword[reg_inj_pos0] = ~write.codeword[reg_inj_pos0];
        if (reg_inj_two && int'(reg_inj_pos1) < UOD_CW_W && reg_inj_pos1 != reg_inj_pos0) begin
          write.codeword[reg_inj_pos1] = ~write.codeword[reg_inj_pos1];
        end
        inj_done_due.push_back(cycle + ENCODE_DUE);
        model_inj = 1'b0;
      end
      write_q.push_back(write);
      ref_cw[key]     = write.codeword;
      last_write[key] = cycle;
      fwd_last[key]   = '{cycle: cycle, data: merged, mark: mark};
    end
  endtask

  task automatic host_cmd(input logic [1:0] op, input int bank, input int col, input data_t data,
                          input logic [UOD_MASK_W-1:0] mask, input bit half = 1'b0);
    @(negedge clk);
    issue(op, bank, col, data, mask, half);
  endtask

  // Host read in this cycle whose outcome is given by the caller
  task automatic read_expect(input int bank, input int col, input data_t data, input logic corr,
                             input logic ue);
    issue(UOD_COP_RD, bank, col, '0, '0);
    read_q[$].data = data;
    read_q[$].corr = corr;
    read_q[$].ue   = ue;
  endtask

  task automatic drain();
    idle(DRAIN_CYCLES);
    while (read_q.size() != 0 || write_q.size() != 0 || ecs_q.size() != 0 || ecs_res_q.size() != 0 ||
           march_res_q.size() != 0)
      idle();
    idle(2);
  endtask

  task automatic start_phase(input string name);
    drain();
    phase      = name;
    host_reads = 0;
    host_corr  = 0;
    host_ue    = 0;
  endtask

  function automatic int pick_flagged_pair(output int a, output int b);
    decoded_t decoded;
    do begin
      a       = $urandom_range(UOD_DATA_W - 1);
      b       = $urandom_range(UOD_DATA_W - 1);
      decoded = model_decode((cw_t'(1) << a) ^ (cw_t'(1) << b));
    end while (a == b || !decoded.ue);
    return 0;
  endfunction

  function automatic bit in_half(input int pos, input int half);
    if (half < 0 || pos >= UOD_DATA_W) return 1'b0;
    return (pos >= UOD_HALF_W) == (half == 1);
  endfunction

  // Double error whose syndrome is a given mark syndrome, with neither bit in
  // data half clear_half (0 low, 1 high, -1 none)
  function automatic void pick_alias_pair(input logic [UOD_CHK_W-1:0] syndrome,
                                          input int clear_half, output int a, output int b);
    int pairs  [$];
    int choice;
    for (int first = 0; first < UOD_CW_W; first++) begin
      for (int second = first + 1; second < UOD_CW_W; second++) begin
        bit clear = !in_half(first, clear_half) && !in_half(second, clear_half);
        if (clear && (column(first) ^ column(second)) == syndrome) begin
          pairs.push_back(first * UOD_CW_W + second);
        end
      end
    end
    if (pairs.size() == 0) $fatal(1, "no double error with syndrome %h", syndrome);
    choice = pairs[$urandom_range(pairs.size()-1)];
    a      = choice / UOD_CW_W;
    b      = choice % UOD_CW_W;
  endfunction

  // ==========================================================================
  // Error tables from the table script
  // ==========================================================================

  logic [7:0] single_table[2*NUM_SINGLES];
  logic [7:0] double_table[4*NUM_DOUBLES];

  task automatic load_tables();
    string single_path;
    string double_path;
    if (!$value$plusargs("ecc_single_table=%s", single_path))
      $fatal(1, "+ecc_single_table missing");
    if (!$value$plusargs("ecc_double_table=%s", double_path))
      $fatal(1, "+ecc_double_table missing");
    for (int index = 0; index < 2 * NUM_SINGLES; index++) single_table[index] = 'x;
    for (int index = 0; index < 4 * NUM_DOUBLES; index++) double_table[index] = 'x;
    $readmemh(single_path, single_table);
    $readmemh(double_path, double_table);
    if ($isunknown(single_table[2*NUM_SINGLES-1])) $fatal(1, "single table short: %s", single_path);
    if ($isunknown(double_table[4*NUM_DOUBLES-1])) $fatal(1, "double table short: %s", double_path);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Every single-bit error, one read per cycle
  task automatic test_singles();
    start_phase("singles");
    for (int pos = 0; pos < NUM_SINGLES; pos++) begin
      int    bank = pos % UOD_NUM_BANKS;
      int    col = pos / UOD_NUM_BANKS;
      data_t data = random_data();
      cw_t   codeword = model_encode(data, MARK_NONE);
      if (single_table[2*pos] != pos || single_table[2*pos+1] != pos) begin
        fail($sformatf(
             "single table line %0d is %h %h", pos, single_table[2*pos], single_table[2*pos+1]));
      end
      if (model_flip(column(pos)) != pos) fail($sformatf("model does not correct bit %0d", pos));
      codeword[pos] = ~codeword[pos];
      @(negedge clk);
      plant(bank, col, codeword);
      read_expect(bank, col, data, 1'b1, 1'b0);
    end
    drain();
    $display("singles: %0d of %0d corrected", host_corr, NUM_SINGLES);
    if (host_reads != NUM_SINGLES || host_corr != NUM_SINGLES || host_ue != 0)
      fail("singles count");
  endtask

  // Every double-bit pattern against the table, one read per cycle
  task automatic test_doubles();
    int index = 0;
    int table_miscorrected = 0;
    start_phase("doubles");
    for (int a = 0; a < UOD_CW_W; a++) begin
      for (int b = a + 1; b < UOD_CW_W; b++) begin
        int    bank = index % UOD_NUM_BANKS;
        int    col = (index / UOD_NUM_BANKS) % UOD_NUM_COLS;
        data_t data = random_data();
        cw_t   codeword = model_encode(data, MARK_NONE);
        int    outcome = double_table[4*index+2];
        int    pos = double_table[4*index+3];
        data_t expected;
        if (double_table[4*index] != a || double_table[4*index+1] != b || outcome > 1) begin
          fail($sformatf("double table line %0d malformed", index));
        end
        codeword[a] = ~codeword[a];
        codeword[b] = ~codeword[b];
        expected    = codeword[UOD_DATA_W-1:0];
        if (outcome == 1) begin
          table_miscorrected++;
          if (pos < UOD_DATA_W) expected[pos] = ~expected[pos];
          if (model_flip(model_syndrome(codeword)) != pos) fail("model and table disagree");
        end else if (model_flip(model_syndrome(codeword)) >= 0) begin
          fail("model and table disagree");
        end
        @(negedge clk);
        plant(bank, col, codeword);
        read_expect(bank, col, expected, outcome == 1, outcome == 0);
        index++;
      end
    end
    drain();
    $display("doubles: %0d read, %0d miscorrected, %0d flagged (table %0d miscorrected)",
             host_reads, host_corr, host_ue, table_miscorrected);
    if (host_reads != NUM_DOUBLES || host_corr + host_ue != NUM_DOUBLES ||
        host_corr != table_miscorrected) begin
      fail("doubles count");
    end
    if (host_corr > MISCORRECT_LIMIT) fail("more double-bit patterns miscorrected than the limit");
  endtask

  // Masked writes onto double errors and onto poisoned codewords
  task automatic test_poison();
    int a, b;
    start_phase("poison");
    for (int trial = 0; trial < 16; trial++) begin
      int                    bank = trial;
      int                    col = 3;
      logic [UOD_MASK_W-1:0] keep = trial < 4 ? 16'h0000 : 16'($urandom) | 16'h0001;
      cw_t                   codeword = model_encode(random_data(), MARK_NONE);
      void'(pick_flagged_pair(a, b));
      codeword[a] = ~codeword[a];
      codeword[b] = ~codeword[b];
      idle();
      plant(bank, col, codeword);
      host_cmd(UOD_COP_WRM, bank, col, random_data(), keep);
      idle(5);
      host_cmd(UOD_COP_RD, bank, col, '0, '0);
      if (read_q[$].ue !== (keep != '0)) fail("poison model");

      // A second masked write keeps the poison, a full write clears it
      host_cmd(UOD_COP_WRM, bank, col, random_data(), 16'h8000);
      idle(trial % 4);
      host_cmd(UOD_COP_WRM, bank, col, random_data(), 16'h0100);
      idle(5);
      host_cmd(UOD_COP_RD, bank, col, '0, '0);
      host_cmd(UOD_COP_WR, bank, col, random_data(), 16'hFFFF);
      idle(5);
      host_cmd(UOD_COP_RD, bank, col, '0, '0);
      if (read_q[$].ue !== 1'b0) fail("full write left poison");
    end
    drain();
    $display("poison: %0d reads, %0d flagged", host_reads, host_ue);
  endtask

  // Masked writes onto every double error whose syndrome is a half mark's,
  // keeping bytes of the half that the mark would leave known. x8 accepts no
  // half mark, so each write poisons the whole codeword. Every other codeword
  // holds the fill in the half of the mark.
  task automatic test_alias_poison();
    int trial = 0;
    start_phase("alias poison");
    for (int first = 0; first < UOD_CW_W; first++) begin
      for (int second = first + 1; second < UOD_CW_W; second++) begin
        logic  [ UOD_CHK_W-1:0] syndrome = column(first) ^ column(second);
        bit                     low_mark = syndrome == UOD_MARK_LO_SYN;
        int                     bank = trial % UOD_NUM_BANKS;
        int                     col = 4 + trial / UOD_NUM_BANKS;
        logic  [UOD_MASK_W-1:0] keep;
        data_t                  data;
        cw_t                    codeword;
        if (!low_mark && syndrome != UOD_MARK_HI_SYN) continue;
        keep = low_mark ? {8'($urandom) | 8'h01, 8'h00} : {8'h00, 8'($urandom) | 8'h80};
        data = trial % 2 ? data_with_fill(low_mark ? MARK_LO : MARK_HI) : random_data();
        codeword = model_encode(data, MARK_NONE);
        codeword[first] = ~codeword[first];
        codeword[second] = ~codeword[second];
        trial++;
        idle();
        plant(bank, col, codeword);
        host_cmd(UOD_COP_WRM, bank, col, random_data(), keep);
        if (model_syndrome(write_q[$].codeword) != UOD_POISON_SYN)
          fail($sformatf("bits %0d and %0d: model wrote no poison", first, second));
        idle(5);
        host_cmd(UOD_COP_RD, bank, col, '0, '0);
        if (read_q[$].ue !== 1'b1) fail("alias poison model");
      end
    end
    drain();
    $display("alias poison: %0d masked writes, %0d reads, %0d flagged", trial, host_reads, host_ue);
    if (trial != 128 || host_ue != trial) fail("alias poison count");
  endtask

  // WR or WRM followed by WRM to the same codeword at gaps 1 to 8
  task automatic test_forwarding_sweep();
    start_phase("forwarding");
    for (int first_wrm = 0; first_wrm < 2; first_wrm++) begin
      for (int gap = 1; gap <= 8; gap++) begin
        for (int variant = 0; variant < 4; variant++) begin
          int                    bank = (gap * 4 + variant) % UOD_NUM_BANKS;
          int                    col = 10 + first_wrm;
          int                    other = (bank + 9) % UOD_NUM_BANKS;
          logic [UOD_MASK_W-1:0] first_keep = first_wrm ? 16'h00FF << (variant * 2) : 16'h0000;
          logic [UOD_MASK_W-1:0] second_keep;
          second_keep = first_wrm ? ~first_keep | 16'h0001 : 16'h5555 << (variant % 2);
          if (second_keep == 16'hFFFF) second_keep = 16'h7FFF;
          idle();
          plant(bank, col, model_encode(random_data(), MARK_NONE));
          if (variant == 3) begin
            cw_t codeword = model_encode(random_data(), MARK_NONE);
            codeword[variant*17] = ~codeword[variant*17];
            plant(bank, col, codeword);
          end
          idle(5);
          host_cmd(first_wrm ? UOD_COP_WRM : UOD_COP_WR, bank, col, random_data(), first_keep);
          for (int filler = 1; filler < gap; filler++) begin
            host_cmd(UOD_COP_RD, other, filler, '0, '0);
          end
          host_cmd(UOD_COP_WRM, bank, col, random_data(), second_keep);
          idle(5);
          host_cmd(UOD_COP_RD, bank, col, '0, '0);
        end
      end
    end
    drain();
    $display("forwarding: sweep of gaps 1 to 8 done, %0d reads", host_reads);
  endtask

  // Random same-codeword writes at one command per cycle. The half bit is
  // driven at random, and x8 must ignore it.
  task automatic test_random_stream(input int length);
    int banks[3] = '{0, 5, 0};
    int cols [3] = '{20, 20, 21};
    start_phase("random");
    for (int step = 0; step < length; step++) begin
      int                    target = $urandom_range(2);
      bit                    half = $urandom_range(1);
      key_t                  key = key_of(banks[target], cols[target]);
      int                    choice = $urandom_range(99);
      logic [UOD_MASK_W-1:0] keep;
      case ($urandom_range(
          3
      ))
        0: keep = '0;
        1: keep = 16'hFFFF;
        default: keep = 16'($urandom);
      endcase
      if (choice < 3) begin
        // Quiet spell with a planted error or mark on a settled codeword
        idle(6);
        if (can_read(key)) begin
          cw_t codeword = ref_get(key);
          if (model_syndrome(codeword) == '0) begin
            int plant_kind = $urandom_range(5);
            if (plant_kind == 5) begin
              codeword = model_encode(codeword[UOD_DATA_W-1:0], mark_t'($urandom_range(3, 1)));
            end else if (plant_kind == 0) begin
              int a, b;
              void'(pick_flagged_pair(a, b));
              codeword[a] = ~codeword[a];
              codeword[b] = ~codeword[b];
            end else begin
              int pos = $urandom_range(UOD_CW_W - 1);
              codeword[pos] = ~codeword[pos];
            end
            plant(banks[target], cols[target], codeword);
          end
        end
      end else if (choice < 20 && can_read(key)) begin
        host_cmd(UOD_COP_RD, banks[target], cols[target], '0, '0, half);
      end else if (choice < 45) begin
        host_cmd(UOD_COP_WR, banks[target], cols[target], random_data(), keep, half);
      end else begin
        host_cmd(UOD_COP_WRM, banks[target], cols[target], random_data(), keep, half);
      end
    end
    idle(6);
    for (int target = 0; target < 3; target++)
      host_cmd(UOD_COP_RD, banks[target], cols[target], '0, '0);
    drain();
    $display("random: %0d commands, %0d reads, %0d corrected, %0d flagged", length, host_reads,
             host_corr, host_ue);
  endtask

  // Read five cycles after a write to the same codeword
  task automatic test_read_after_write();
    start_phase("read after write");
    for (int trial = 0; trial < 32; trial++) begin
      int bank = trial;
      int col = 30;
      host_cmd(trial % 2 ? UOD_COP_WRM : UOD_COP_WR, bank, col, random_data(), 16'($urandom));
      idle(UOD_COL_WR_OFS - UOD_COL_RD_OFS);
      host_cmd(UOD_COP_RD, bank, col, '0, '0);
    end
    drain();
    $display("read after write: %0d reads at gap 5", host_reads);
  endtask

  // Check-bit override, host writes only
  task automatic test_override();
    start_phase("override");
    reg_chk_ovr_val = 8'h5A;
    reg_chk_ovr_en  = 1'b1;
    model_ovr       = 1'b1;
    for (int trial = 0; trial < 8; trial++) begin
      host_cmd(trial % 2 ? UOD_COP_WRM : UOD_COP_WR, trial, 40, random_data(), 16'h00F0);
    end
    // ECS write-back during the override keeps its computed check bits
    begin
      cw_t codeword = model_encode(random_data(), MARK_NONE);
      codeword[77] = ~codeword[77];
      idle();
      plant(20, 40, codeword);
      ecs_q.push_back('{bank: 20, col: 40, stale: 1'b0, read_cw: '0});
    end
    drain();
    reg_chk_ovr_en = 1'b0;
    model_ovr      = 1'b0;
    for (int trial = 0; trial < 8; trial++) host_cmd(UOD_COP_RD, trial, 40, '0, '0);
    host_cmd(UOD_COP_RD, 20, 40, '0, '0);
    drain();
    $display("override: %0d reads, %0d corrected, %0d flagged", host_reads, host_corr, host_ue);
  endtask

  // One- and two-bit injection on the next host write
  task automatic arm_injection(input int pos0, input int pos1, input bit two);
    idle(6);
    reg_inj_pos0    = pos0[7:0];
    reg_inj_pos1    = pos1[7:0];
    reg_inj_two     = two;
    reg_inj_arm     = 1'b1;
    model_inj       = 1'b1;
  endtask

  task automatic test_injection();
    int cases[8][3] = '{
        '{5, 0, 0},
        '{130, 0, 0},
        '{3, 100, 1},
        '{0, 120, 1},
        '{200, 0, 0},
        '{64, 250, 1},
        '{135, 128, 1},
        '{127, 1, 1}
    };
    start_phase("injection");
    for (int trial = 0; trial < 8; trial++) begin
      int bank = trial;
      arm_injection(cases[trial][0], cases[trial][1], cases[trial][2]);
      if (trial == 2) begin
        // An ECS write-back while armed is not injected
        cw_t codeword = model_encode(random_data(), MARK_NONE);
        codeword[9] = ~codeword[9];
        plant(21, 50, codeword);
        ecs_q.push_back('{bank: 21, col: 50, stale: 1'b0, read_cw: '0});
        idle(8);
      end
      host_cmd(trial % 3 == 1 ? UOD_COP_WRM : UOD_COP_WR, bank, 50, random_data(), 16'h0F00);
      host_cmd(UOD_COP_WR, bank, 51, random_data(), '0);
      host_cmd(UOD_COP_WRM, bank, 52, random_data(), 16'h000F);
      host_cmd(UOD_COP_WR, bank, 53, random_data(), '0);
      idle(8);
      if (reg_inj_arm) fail("arm bit never cleared");
      for (int col = 50; col < 54; col++) host_cmd(UOD_COP_RD, bank, col, '0, '0);
    end
    drain();
    if (inj_done_due.size() != 0) fail("injection pulses missing at the end");
    $display("injection: %0d reads, %0d corrected, %0d flagged", host_reads, host_corr, host_ue);
  endtask

  // ECC register write in the next cycle
  task automatic ecc_reg_write(input logic [7:0] addr, input logic [7:0] data);
    @(negedge clk);
    cmd_col_valid_p2 = 1'b0;
    bist_col_req     = 1'b0;
    reg_write        = 1'b1;
    reg_addr         = addr;
    reg_wdata        = data;
    @(negedge clk);
    cmd_col_valid_p2 = 1'b0;
    reg_write        = 1'b0;
    reg_addr         = UOD_REG_ECC_CTL;
  endtask

  // Write A in host cycle tA takes an arming in its cycle 5, and ECC_CTL is
  // armed again in cycle c = tA + offset while a host write follows in every
  // cycle. The first write whose cycle 0 is c-4 or later takes the new
  // arming, and a read of ECC_CTL shows the arm bit clear from cycle 6 of
  // each injected write.
  task automatic rearm_case(input int offset, input bit two_same);
    localparam int WRITES = 10;
    localparam int READS = 16;
    logic [7:0] ctl;
    int         pos;
    int         col;
    int         second;
    bit         expected;
    pos = $urandom_range(UOD_CW_W - 1);
    col = 40 + offset + (two_same ? 8 : 0);
    ctl = 8'(1 << UOD_ECC_CTL_INJ_ARM) | (two_same ? 8'(1 << UOD_ECC_CTL_INJ_TWO) : 8'h00);
    second = offset >= 5 ? offset - 4 : -1;
    reg_inj_pos0 = pos[7:0];
    reg_inj_pos1 = pos[7:0];
    reg_inj_two  = two_same;
    ecc_reg_write(UOD_REG_ECC_POS0, pos[7:0]);
    ecc_reg_write(UOD_REG_ECC_POS1, pos[7:0]);
    ecc_reg_write(UOD_REG_ECC_CTL, ctl);
    idle(2);

    // Iteration n issues the write whose cycle 0 is tA + n and reads ECC_CTL
    // in cycle tA + n + 2
    for (int n = 0; n < READS; n++) begin
      int delta = n + UOD_COL_RD_OFS;
      @(negedge clk);
      bist_col_req     = 1'b0;
      cmd_col_valid_p2 = 1'b0;
      reg_write        = n + UOD_COL_RD_OFS == offset;
      reg_wdata        = ctl;
      if (n < WRITES) begin
        model_inj = n == 0 || n == second;
        issue(UOD_COP_WR, n, col, random_data(), '0);
      end
      if (delta <= 5) expected = 1'b1;
      else if (second < 0) expected = 1'b0;
      else expected = delta == offset + 1;
      #1;
      if (reg_ecc_rdata[UOD_ECC_CTL_INJ_ARM] !== expected) begin
        fail($sformatf("re-arm at tA+%0d: ECC_CTL read in cycle tA+%0d shows arm %b", offset,
                       delta, reg_ecc_rdata[UOD_ECC_CTL_INJ_ARM]));
      end
    end
    @(negedge clk);
    reg_write = 1'b0;
    model_inj = 1'b0;

    // No arming is left for a later write
    idle(40);
    host_cmd(UOD_COP_WR, 20, col, random_data(), '0);
    idle(8);
    #1;
    if (reg_ecc_rdata[UOD_ECC_CTL_INJ_ARM]) fail($sformatf("re-arm at tA+%0d: arm bit left set",
                                                            offset));
    for (int n = 0; n < WRITES; n++) host_cmd(UOD_COP_RD, n, col, '0, '0);
    host_cmd(UOD_COP_RD, 20, col, '0, '0);
    drain();
  endtask

  task automatic test_injection_rearm();
    start_phase("injection re-arm");
    reg_file_on = 1'b1;
    for (int offset = 3; offset <= 8; offset++) rearm_case(offset, 1'b0);
    rearm_case(8, 1'b1);
    ecc_reg_write(UOD_REG_ECC_CTL, 8'h00);
    reg_file_on  = 1'b0;
    reg_inj_two  = 1'b0;
    reg_inj_pos0 = '0;
    reg_inj_pos1 = '0;
    drain();
    if (inj_done_due.size() != 0) fail("injection pulses missing at the end");
    $display("injection re-arm: %0d reads, %0d corrected, %0d flagged", host_reads, host_corr,
             host_ue);
  endtask

  // Decoder bypass
  task automatic test_bypass();
    int a, b;
    start_phase("bypass");
    reg_ecc_bypass = 1'b1;
    model_bypass   = 1'b1;
    for (int trial = 0; trial < 8; trial++) begin
      cw_t codeword = model_encode(random_data(), MARK_NONE);
      if (trial % 2 == 0) begin
        codeword[trial*15] = ~codeword[trial*15];
      end else begin
        void'(pick_flagged_pair(a, b));
        codeword[a] = ~codeword[a];
        codeword[b] = ~codeword[b];
      end
      idle();
      plant(trial, 60, codeword);
      plant(trial, 61, codeword);
      plant(trial + 16, 60, codeword);
      host_cmd(UOD_COP_RD, trial, 60, '0, '0);
      host_cmd(UOD_COP_WRM, trial, 61, random_data(), 16'hF0F0);
      ecs_q.push_back('{bank: trial + 16, col: 60, stale: 1'b0, read_cw: '0});
    end
    drain();
    reg_ecc_bypass = 1'b0;
    model_bypass   = 1'b0;
    for (int trial = 0; trial < 8; trial++) begin
      host_cmd(UOD_COP_RD, trial, 61, '0, '0);
      host_cmd(UOD_COP_RD, trial + 16, 60, '0, '0);
    end
    drain();
    $display("bypass: %0d reads, %0d corrected, %0d flagged", host_reads, host_corr, host_ue);
  endtask

  // ECS reads among host traffic, write-back of corrected codewords only
  task automatic test_ecs(input int count);
    int planted_single = 0;
    int grants_before = ecs_grants;
    int writebacks_before = ecs_writebacks;
    start_phase("ecs");
    idle();
    for (int index = 0; index < count; index++) begin
      int  bank = 16 + index % 16;
      int  col = index / 16;
      cw_t codeword = model_encode(random_data(), MARK_NONE);
      case (index % 6)
        1, 2: begin
          int pos = $urandom_range(UOD_CW_W - 1);
          codeword[pos] = ~codeword[pos];
          planted_single++;
        end
        3: begin
          int a, b;
          void'(pick_flagged_pair(a, b));
          codeword[a] = ~codeword[a];
          codeword[b] = ~codeword[b];
        end
        4: begin
          codeword[0]   = ~codeword[0];
          codeword[120] = ~codeword[120];
        end
        5: codeword = model_encode(random_data(), MARK_BOTH);
        default: ;
      endcase
      plant(bank, col, codeword);
      ecs_q.push_back('{bank: bank, col: col, stale: 1'b0, read_cw: '0});
    end
    while (ecs_q.size() != 0) begin
      int   bank = $urandom_range(15);
      int   col = $urandom_range(7);
      key_t key = key_of(bank, col);
      int   choice = $urandom_range(99);
      if (choice < 30) idle();
      else if (choice < 55 && can_read(key)) host_cmd(UOD_COP_RD, bank, col, '0, '0);
      else if (choice < 75) host_cmd(UOD_COP_WR, bank, col, random_data(), '0);
      else host_cmd(UOD_COP_WRM, bank, col, random_data(), 16'($urandom));
    end
    drain();
    $display("ecs: %0d grants, %0d write-backs, %0d codewords with one flipped bit",
             ecs_grants - grants_before, ecs_writebacks - writebacks_before, planted_single);
  endtask

  // Host write to the codeword issued before the ECS read but landing after it
  task automatic test_ecs_landing();
    start_phase(model_x4 ? "x4 ecs landing" : "ecs landing");
    for (int landing = -1; landing <= 3; landing++) begin
      int  bank = 30;
      int  col = 60 + (landing + 1) % 4;
      bit  half = landing % 2 != 0;
      cw_t codeword = model_encode(random_data(), MARK_NONE);
      codeword[33] = ~codeword[33];
      idle(6);
      plant(bank, col, codeword);
      host_cmd(UOD_COP_WR, bank, col, random_data(), '0, half);
      idle(3 - landing);
      ecs_q.push_back('{bank: bank, col: col, stale: landing >= 0, read_cw: codeword});
      idle(8);
      host_cmd(UOD_COP_RD, bank, col, '0, '0, half);
      if (model_x4) host_cmd(UOD_COP_RD, bank, col, '0, '0, !half);
      drain();
    end
    $display("%s: host writes landing after the ECS read win", phase);
  endtask

  // ==========================================================================
  // x4 organization and half marks
  // ==========================================================================

  typedef enum int {
    CW_CLEAN,
    CW_SINGLE_LO,
    CW_SINGLE_HI,
    CW_SINGLE_CHK,
    CW_DOUBLE,
    CW_MISCORRECTED,
    CW_MARK_LO,
    CW_MARK_HI,
    CW_MARK_BOTH,
    CW_MARK_LO_EVEN,
    CW_MARK_HI_EVEN,
    CW_MARK_LO_RANDOM,
    CW_MARK_HI_RANDOM,
    CW_MARK_LO_NEAR,
    CW_MARK_HI_NEAR,
    CW_MARK_LO_SWAPPED,
    CW_MARK_HI_SWAPPED,
    CW_DOUBLE_LO_SYN,
    CW_DOUBLE_HI_SYN,
    CW_ALIAS_LO_FILL,
    CW_ALIAS_HI_FILL
  } cw_kind_t;

  localparam int NUM_KINDS = CW_ALIAS_HI_FILL + 1;

  // Organization, changed only while the datapath is idle
  task automatic set_org(input bit x4);
    drain();
    cmd_org_x4 = x4;
    model_x4   = x4;
  endtask

  function automatic mark_t mark_of(input cw_t codeword);
    decoded_t decoded = model_decode(codeword);
    return decoded.unk;
  endfunction

  // Random data with the fill in one half, or none
  function automatic data_t data_with_fill(input mark_t half);
    data_t data = random_data();
    if (half[0]) data[UOD_HALF_W-1:0] = UOD_HALF_FILL;
    if (half[1]) data[UOD_DATA_W-1:UOD_HALF_W] = UOD_HALF_FILL;
    return data;
  endfunction

  // Codeword of a given kind with random data
  function automatic cw_t make_codeword(input cw_kind_t kind);
    data_t data;
    mark_t mark;
    cw_t   codeword;
    int a, b;
    case (kind)
      CW_MARK_LO, CW_MARK_LO_EVEN, CW_MARK_LO_NEAR, CW_ALIAS_LO_FILL, CW_MARK_HI_SWAPPED:
      data = data_with_fill(MARK_LO);
      CW_MARK_HI, CW_MARK_HI_EVEN, CW_MARK_HI_NEAR, CW_ALIAS_HI_FILL, CW_MARK_LO_SWAPPED:
      data = data_with_fill(MARK_HI);
      default: data = random_data();
    endcase
    case (kind)
      CW_MARK_LO_NEAR: a = $urandom_range(UOD_HALF_W - 1);
      CW_MARK_HI_NEAR: a = $urandom_range(UOD_DATA_W - 1, UOD_HALF_W);
      default: a = -1;
    endcase
    if (a >= 0) data[a] = ~data[a];
    case (kind)
      CW_MARK_LO, CW_MARK_LO_EVEN, CW_MARK_LO_RANDOM, CW_MARK_LO_NEAR, CW_MARK_LO_SWAPPED:
      mark = MARK_LO;
      CW_MARK_HI, CW_MARK_HI_EVEN, CW_MARK_HI_RANDOM, CW_MARK_HI_NEAR, CW_MARK_HI_SWAPPED:
      mark = MARK_HI;
      CW_MARK_BOTH: mark = MARK_BOTH;
      default: mark = MARK_NONE;
    endcase
    codeword = model_encode(data, mark);

    case (kind)
      CW_SINGLE_LO: a = $urandom_range(UOD_HALF_W - 1);
      CW_SINGLE_HI: a = $urandom_range(UOD_DATA_W - 1, UOD_HALF_W);
      CW_SINGLE_CHK: a = $urandom_range(UOD_CW_W - 1, UOD_DATA_W);
      CW_MARK_LO_EVEN, CW_MARK_HI_EVEN: a = $urandom_range(UOD_DATA_W - 1, UOD_DATA_W - 8);
      default: a = -1;
    endcase
    if (a >= 0) codeword[a] = ~codeword[a];

    case (kind)
      CW_DOUBLE: void'(pick_flagged_pair(a, b));
      CW_MISCORRECTED: begin
        a = $urandom_range(UOD_DATA_W - 9);
        b = $urandom_range(UOD_DATA_W - 1, UOD_DATA_W - 8);
      end
      CW_DOUBLE_LO_SYN: pick_alias_pair(UOD_MARK_LO_SYN, -1, a, b);
      CW_DOUBLE_HI_SYN: pick_alias_pair(UOD_MARK_HI_SYN, -1, a, b);
      CW_ALIAS_LO_FILL: pick_alias_pair(UOD_MARK_LO_SYN, 0, a, b);
      CW_ALIAS_HI_FILL: pick_alias_pair(UOD_MARK_HI_SYN, 1, a, b);
      default: a = -1;
    endcase
    if (a >= 0) begin
      codeword[a] = ~codeword[a];
      codeword[b] = ~codeword[b];
    end
    return codeword;
  endfunction

  // Halves that an x4 read flags, as the interface rules give them. The two
  // alias kinds are the stated limit of half marks: a double error outside a
  // half that holds the fill passes as that half's mark.
  function automatic mark_t kind_unknown(input cw_kind_t kind);
    case (kind)
      CW_CLEAN, CW_SINGLE_LO, CW_SINGLE_HI, CW_SINGLE_CHK, CW_MISCORRECTED: return MARK_NONE;
      CW_MARK_LO, CW_ALIAS_LO_FILL: return MARK_LO;
      CW_MARK_HI, CW_ALIAS_HI_FILL: return MARK_HI;
      default: return MARK_BOTH;
    endcase
  endfunction

  // Expected rue of the read just issued, and the fill for a half mark's half
  function automatic void check_half_read(input cw_kind_t kind, input mark_t unknown,
                                          input bit half);
    if (read_q[$].ue !== unknown[half]) fail($sformatf("rue model of kind %s", kind.name()));
    if (unknown != MARK_BOTH && unknown[half] && read_q[$].data !== {half_t'(0), UOD_HALF_FILL})
      fail($sformatf("kind %s: a half mark's half does not read as the fill", kind.name()));
  endfunction

  // Reads of both halves of every kind of codeword, back to back
  task automatic test_x4_reads();
    start_phase("x4 reads");
    set_org(1'b1);
    for (int trial = 0; trial < 4 * NUM_KINDS; trial++) begin
      cw_kind_t kind = cw_kind_t'(trial % NUM_KINDS);
      int       bank = trial % UOD_NUM_BANKS;
      int       col = 2 + trial / UOD_NUM_BANKS;
      bit       first = trial % 3 == 0;
      mark_t    unknown = kind_unknown(kind);
      idle();
      plant(bank, col, make_codeword(kind));
      if (mark_of(ref_get(key_of(bank, col))) != unknown) fail("codeword kind model");
      host_cmd(UOD_COP_RD, bank, col, '0, '0, first);
      check_half_read(kind, unknown, first);
      host_cmd(UOD_COP_RD, bank, col, '0, '0, !first);
      check_half_read(kind, unknown, !first);
    end
    drain();
    $display("x4 reads: %0d reads, %0d corrected, %0d flagged", host_reads, host_corr, host_ue);
    if (host_reads != 8 * NUM_KINDS) fail("x4 read count");
  endtask

  // Two writes to one codeword at gaps 1 to 8, both opcodes, same and other half
  task automatic test_x4_gap_sweep();
    cw_kind_t olds      [3] = '{CW_CLEAN, CW_SINGLE_HI, CW_DOUBLE};
    int       trial = 0;
    start_phase("x4 gaps");
    set_org(1'b1);
    for (int first_wrm = 0; first_wrm < 2; first_wrm++) begin
      for (int second_wrm = 0; second_wrm < 2; second_wrm++) begin
        for (int same = 0; same < 2; same++) begin
          for (int gap = 1; gap <= 8; gap++) begin
            foreach (olds[index]) begin
              int         bank = trial % UOD_NUM_BANKS;
              int         col = 8 + trial / UOD_NUM_BANKS;
              int         other = (bank + 11) % UOD_NUM_BANKS;
              bit         first_half = $urandom_range(1);
              bit         second_half = same ? first_half : !first_half;
              logic [1:0] first_op = first_wrm ? UOD_COP_WRM : UOD_COP_WR;
              logic [1:0] second_op = second_wrm ? UOD_COP_WRM : UOD_COP_WR;
              trial++;
              idle();
              plant(bank, col, make_codeword(olds[index]));
              host_cmd(first_op, bank, col, random_data(), 16'($urandom), first_half);
              for (int filler = 1; filler < gap; filler++) begin
                if (filler % 2)
                  host_cmd(UOD_COP_RD, other, 60 + filler % 3, '0, '0, filler % 4 > 1);
                else host_cmd(UOD_COP_WR, other, 63, random_data(), '0, filler % 4 > 1);
              end
              host_cmd(second_op, bank, col, random_data(), 16'($urandom), second_half);
              if (olds[index] == CW_DOUBLE && !first_wrm && !second_wrm && !same && model_syndrome(
                      write_q[$].codeword
                  ) != '0) begin
                fail("both halves written over a double error did not leave a clean codeword");
              end
              idle(5);
              host_cmd(UOD_COP_RD, bank, col, '0, '0, 1'b0);
              host_cmd(UOD_COP_RD, bank, col, '0, '0, 1'b1);
            end
          end
        end
      end
    end
    drain();
    $display("x4 gaps: %0d write pairs, %0d reads, %0d flagged", trial, host_reads, host_ue);
  endtask

  // One write onto a codeword of a given kind, with the mark that the rule gives
  task automatic mark_step(input int bank, input int col, input logic [1:0] op, input bit half,
                           input logic [UOD_MASK_W-1:0] keep, input mark_t expected,
                           input string label);
    host_cmd(op, bank, col, random_data(), keep, half);
    if (mark_of(write_q[$].codeword) !== expected) begin
      fail($sformatf(
           "%s: model wrote mark %b, rule gives %b", label, mark_of(write_q[$].codeword), expected
           ));
    end
  endtask

  typedef struct {
    string                 label;
    bit                    x4;
    cw_kind_t              old;
    logic [1:0]            first_op;
    bit                    first_half;
    logic [UOD_MASK_W-1:0] first_keep;
    mark_t                 first_mark;
    logic [1:0]            second_op;
    bit                    second_half;
    logic [UOD_MASK_W-1:0] second_keep;
    mark_t                 second_mark;
  } mark_case_t;

  // Every transition of the mark, each second write at gaps 1 to 8
  task automatic test_mark_transitions();
    mark_case_t cases[] = '{
        '{
            "both to low, low to none",
            1,
            CW_DOUBLE,
            UOD_COP_WR,
            1,
            0,
            MARK_LO,
            UOD_COP_WR,
            0,
            0,
            MARK_NONE
        },
        '{
            "both to high, high to none",
            1,
            CW_DOUBLE,
            UOD_COP_WR,
            0,
            0,
            MARK_HI,
            UOD_COP_WR,
            1,
            0,
            MARK_NONE
        },
        '{
            "both to high, high kept",
            1,
            CW_MARK_BOTH,
            UOD_COP_WR,
            0,
            0,
            MARK_HI,
            UOD_COP_WRM,
            0,
            16'h0080,
            MARK_HI
        },
        '{
            "low kept, low to none",
            1,
            CW_MARK_LO,
            UOD_COP_WR,
            1,
            0,
            MARK_LO,
            UOD_COP_WRM,
            0,
            16'h0000,
            MARK_NONE
        },
        '{
            "low kept by a masked write",
            1,
            CW_MARK_LO,
            UOD_COP_WRM,
            0,
            16'h0001,
            MARK_LO,
            UOD_COP_WRM,
            1,
            16'h00FF,
            MARK_LO
        },
        '{
            "high kept, high to none",
            1,
            CW_MARK_HI,
            UOD_COP_WR,
            0,
            0,
            MARK_HI,
            UOD_COP_WR,
            1,
            0,
            MARK_NONE
        },
        '{
            "high kept by a masked write",
            1,
            CW_MARK_HI,
            UOD_COP_WRM,
            1,
            16'h0010,
            MARK_HI,
            UOD_COP_WRM,
            1,
            16'h0000,
            MARK_NONE
        },
        '{
            "even error on a low mark",
            1,
            CW_MARK_LO_EVEN,
            UOD_COP_WR,
            0,
            0,
            MARK_HI,
            UOD_COP_WR,
            1,
            0,
            MARK_NONE
        },
        '{
            "low mark syndrome without the fill",
            1,
            CW_MARK_LO_RANDOM,
            UOD_COP_WR,
            1,
            0,
            MARK_LO,
            UOD_COP_WR,
            0,
            0,
            MARK_NONE
        },
        '{
            "both kept, then the high half written",
            1,
            CW_DOUBLE,
            UOD_COP_WRM,
            0,
            16'h0001,
            MARK_BOTH,
            UOD_COP_WR,
            1,
            0,
            MARK_LO
        },
        '{
            "x8 poison kept by masked writes",
            0,
            CW_MARK_BOTH,
            UOD_COP_WRM,
            0,
            16'h00F0,
            MARK_BOTH,
            UOD_COP_WRM,
            0,
            16'hFF00,
            MARK_BOTH
        },
        '{
            "x8 double error kept in the high half",
            0,
            CW_DOUBLE,
            UOD_COP_WRM,
            0,
            16'h0F00,
            MARK_BOTH,
            UOD_COP_WRM,
            0,
            16'h0000,
            MARK_NONE
        },
        '{
            "x8 both kept, both to none",
            0,
            CW_MARK_BOTH,
            UOD_COP_WRM,
            0,
            16'h0101,
            MARK_BOTH,
            UOD_COP_WRM,
            0,
            16'h0000,
            MARK_NONE
        },
        '{
            "x8 low mark and fill, low byte kept",
            0,
            CW_MARK_LO,
            UOD_COP_WRM,
            0,
            16'h0001,
            MARK_BOTH,
            UOD_COP_WRM,
            0,
            16'hFF00,
            MARK_BOTH
        },
        '{
            "x8 low mark and fill, high half kept",
            0,
            CW_MARK_LO,
            UOD_COP_WRM,
            0,
            16'hFF00,
            MARK_BOTH,
            UOD_COP_WRM,
            0,
            16'hFFFF,
            MARK_BOTH
        },
        '{
            "x8 high mark and fill, full write",
            0,
            CW_MARK_HI,
            UOD_COP_WRM,
            0,
            16'h8000,
            MARK_BOTH,
            UOD_COP_WR,
            0,
            16'hFFFF,
            MARK_NONE
        },
        '{
            "x8 high mark and fill, low half kept",
            0,
            CW_MARK_HI,
            UOD_COP_WRM,
            0,
            16'h00FF,
            MARK_BOTH,
            UOD_COP_WRM,
            0,
            16'h0000,
            MARK_NONE
        }
    };
    int trial = 0;
    start_phase("marks");
    foreach (cases[index]) begin
      mark_case_t step = cases[index];
      set_org(step.x4);
      for (int gap = 1; gap <= 8; gap++) begin
        int bank = trial % UOD_NUM_BANKS;
        int col = 24 + trial / UOD_NUM_BANKS;
        int other = (bank + 5) % UOD_NUM_BANKS;
        trial++;
        idle();
        plant(bank, col, make_codeword(step.old));
        mark_step(bank, col, step.first_op, step.first_half, step.first_keep, step.first_mark,
                  step.label);
        for (int filler = 1; filler < gap; filler++) host_cmd(UOD_COP_RD, other, 40, '0, '0);
        mark_step(bank, col, step.second_op, step.second_half, step.second_keep, step.second_mark,
                  step.label);
        idle(5);
        host_cmd(UOD_COP_RD, bank, col, '0, '0, 1'b0);
        if (step.x4) host_cmd(UOD_COP_RD, bank, col, '0, '0, 1'b1);
      end
    end
    drain();
    $display("marks: %0d write pairs, %0d reads, %0d flagged", trial, host_reads, host_ue);
  endtask

  // Bypass on the read port only, writes merge corrected data
  task automatic test_bypass_merge();
    start_phase("bypass merge");
    for (int x4 = 1; x4 >= 0; x4--) begin
      set_org(x4);
      reg_ecc_bypass = 1'b1;
      model_bypass   = 1'b1;
      for (int trial = 0; trial < 16; trial++) begin
        int       bank = trial;
        bit       half = trial % 2;
        cw_kind_t kind = trial % 4 == 3 ? CW_DOUBLE : half ? CW_SINGLE_LO : CW_SINGLE_HI;
        cw_t      codeword = make_codeword(kind);
        idle();
        plant(bank, 44, codeword);
        plant(bank, 45, codeword);
        host_cmd(UOD_COP_RD, bank, 44, '0, '0, half);
        host_cmd(UOD_COP_RD, bank, 44, '0, '0, !half);
        host_cmd(x4 ? UOD_COP_WR : UOD_COP_WRM, bank, 45, random_data(), half ? 16'h00FF : 16'hFF00,
                 half);
      end
      drain();
      reg_ecc_bypass = 1'b0;
      model_bypass   = 1'b0;
      for (int trial = 0; trial < 16; trial++) begin
        host_cmd(UOD_COP_RD, trial, 45, '0, '0, 1'b0);
        if (trial % 4 != 3 && (read_q[$].corr || read_q[$].ue)) fail("bypass merge model");
        if (x4) host_cmd(UOD_COP_RD, trial, 45, '0, '0, 1'b1);
      end
      drain();
    end
    $display("bypass merge: %0d reads, %0d corrected, %0d flagged", host_reads, host_corr, host_ue);
  endtask

  // Override or injection on a write, then a write of the other half at
  // gaps 1 to 8. Up to gap 4 the second write takes the data from before the
  // test mode, from gap 5 it reads the planted error.
  task automatic test_mode_window();
    int trial = 0;
    start_phase("test mode window");
    for (int x4 = 1; x4 >= 0; x4--) begin
      set_org(x4);
      for (int mode = 0; mode < 3; mode++) begin
        for (int gap = 1; gap <= 8; gap++) begin
          int    bank = trial % UOD_NUM_BANKS;
          int    col = 48 + trial / UOD_NUM_BANKS;
          int    other = (bank + 3) % UOD_NUM_BANKS;
          data_t old_data = random_data();
          data_t new_data = random_data();
          data_t merged = {old_data[UOD_DATA_W-1:UOD_HALF_W], new_data[UOD_HALF_W-1:0]};
          mark_t expected;
          mark_t kept_low_mark = x4 ? MARK_LO : MARK_BOTH;
          int a, b;
          trial++;
          idle(6);
          plant(bank, col, model_encode(old_data, MARK_NONE));
          case (mode)
            0: begin
              // Check byte that makes the codeword read as poisoned
              cw_t poisoned = model_encode(merged, MARK_BOTH);
              reg_chk_ovr_val = poisoned[UOD_CW_W-1:UOD_DATA_W];
              reg_chk_ovr_en  = 1'b1;
              model_ovr_once  = 1'b1;
              expected        = gap <= FWD_WINDOW ? MARK_NONE : kept_low_mark;
            end
            1: begin
              arm_injection($urandom_range(UOD_HALF_W - 1), 0, 1'b0);
              expected = MARK_NONE;
            end
            default: begin
              do void'(pick_flagged_pair(a, b)); while (a >= UOD_HALF_W || b >= UOD_HALF_W);
              arm_injection(a, b, 1'b1);
              expected = gap <= FWD_WINDOW ? MARK_NONE : kept_low_mark;
            end
          endcase
          host_cmd(x4 ? UOD_COP_WR : UOD_COP_WRM, bank, col, new_data, 16'hFF00, 1'b0);
          if (mode == 0) ovr_clear_at = cycle + UOD_COL_WR_OFS - UOD_COL_RD_OFS - 1;
          for (int filler = 1; filler < gap; filler++) host_cmd(UOD_COP_RD, other, 50, '0, '0);
          mark_step(bank, col, x4 ? UOD_COP_WR : UOD_COP_WRM, 1'b1, 16'h00FF, expected, $sformatf(
                    "test mode %0d at gap %0d", mode, gap));
          idle(8);
          if (reg_chk_ovr_en || reg_inj_arm) fail("test mode still set");
          host_cmd(UOD_COP_RD, bank, col, '0, '0, 1'b0);
          if (x4) host_cmd(UOD_COP_RD, bank, col, '0, '0, 1'b1);
        end
      end
    end
    drain();
    if (inj_done_due.size() != 0) fail("injection pulses missing at the end");
    $display("test mode window: %0d write pairs, %0d reads, %0d flagged", trial, host_reads,
             host_ue);
  endtask

  // Write of one half onto an uncorrectable codeword. The other half keeps
  // its old bytes, so it takes the mark and the fill.
  task automatic test_x4_fill();
    cw_kind_t olds[6] = '{
        CW_DOUBLE,
        CW_MARK_BOTH,
        CW_MARK_LO_RANDOM,
        CW_MARK_HI_NEAR,
        CW_DOUBLE_LO_SYN,
        CW_DOUBLE_HI_SYN
    };
    int trial = 0;
    start_phase("x4 fill");
    set_org(1'b1);
    foreach (olds[index]) begin
      for (int variant = 0; variant < 4; variant++) begin
        int                    bank = trial % UOD_NUM_BANKS;
        int                    col = 56 + trial / UOD_NUM_BANKS;
        bit                    half = variant % 2;
        logic  [          1:0] op = variant < 2 ? UOD_COP_WR : UOD_COP_WRM;
        mark_t                 mark = half ? MARK_LO : MARK_HI;
        data_t                 data = random_data();
        cw_t                   written;
        half_t                 own;
        half_t                 marked;
        logic  [UOD_CHK_W-1:0] syndrome;
        trial++;
        idle();
        plant(bank, col, make_codeword(olds[index]));
        host_cmd(op, bank, col, data, 16'h0000, half);
        written  = write_q[$].codeword;
        own      = half_of(written, half);
        marked   = half_of(written, !half);
        syndrome = model_syndrome(written);
        if (mark_of(written) != mark || syndrome != mark_syndrome(mark))
          fail($sformatf("%s: model wrote syndrome %h", olds[index].name(), syndrome));
        if (marked !== UOD_HALF_FILL || own !== data[UOD_HALF_W-1:0])
          fail($sformatf("%s: model wrote %h for a one-half mark", olds[index].name(), written));
        idle(5);
        host_cmd(UOD_COP_RD, bank, col, '0, '0, !half);
        if (read_q[$].data !== {half_t'(0), UOD_HALF_FILL} || read_q[$].ue !== 1'b1)
          fail("marked half model");
        host_cmd(UOD_COP_RD, bank, col, '0, '0, half);
        if (read_q[$].data !== {half_t'(0), data[UOD_HALF_W-1:0]} || read_q[$].ue !== 1'b0)
          fail("written half model");
      end
    end
    drain();
    $display("x4 fill: %0d writes, %0d reads, %0d flagged", trial, host_reads, host_ue);
    if (host_ue != trial) fail("x4 fill count");
  endtask

  // A write that marks one half, then a second write to the codeword at gaps
  // 1 to 5. Up to gap 4 the second write takes the first one's data, fill
  // included, from the in-flight entries, and from gap 5 it decodes the fill
  // from the array.
  task automatic test_x4_fill_forwarding();
    int trial = 0;
    start_phase("x4 fill forwarding");
    set_org(1'b1);
    for (int gap = 1; gap <= FWD_WINDOW + 1; gap++) begin
      for (int variant = 0; variant < 8; variant++) begin
        int                     bank = trial % UOD_NUM_BANKS;
        int                     col = 36 + trial / UOD_NUM_BANKS;
        int                     other = (bank + 7) % UOD_NUM_BANKS;
        bit                     half = variant / 4;
        mark_t                  mark = half ? MARK_LO : MARK_HI;
        bit                     second_half;
        logic  [           1:0] second_op;
        logic  [UOD_MASK_W-1:0] second_keep;
        mark_t                  second_mark;
        case (variant % 4)
          // Written half again, marked half kept
          0: begin
            second_half = half;
            second_op   = UOD_COP_WR;
            second_keep = 16'h0000;
            second_mark = mark;
          end
          // Marked half written, which clears the mark
          1: begin
            second_half = !half;
            second_op   = UOD_COP_WR;
            second_keep = 16'h0000;
            second_mark = MARK_NONE;
          end
          // Marked half written with one byte kept
          2: begin
            second_half = !half;
            second_op   = UOD_COP_WRM;
            second_keep = 16'h0010;
            second_mark = mark;
          end
          // Written half with bytes of the first write kept
          default: begin
            second_half = half;
            second_op   = UOD_COP_WRM;
            second_keep = 16'h00A5;
            second_mark = mark;
          end
        endcase
        trial++;
        idle(6);
        plant(bank, col, make_codeword(CW_DOUBLE));
        mark_step(bank, col, UOD_COP_WR, half, 16'h0000, mark, "first write");
        for (int filler = 1; filler < gap; filler++) host_cmd(UOD_COP_RD, other, 20, '0, '0);
        mark_step(bank, col, second_op, second_half, second_keep, second_mark, $sformatf(
                  "second write, variant %0d at gap %0d", variant % 4, gap));
        if (second_mark != MARK_NONE && half_of(write_q[$].codeword, !half) !== UOD_HALF_FILL)
          fail("second write model lost the fill");
        idle(5);
        host_cmd(UOD_COP_RD, bank, col, '0, '0, 1'b0);
        host_cmd(UOD_COP_RD, bank, col, '0, '0, 1'b1);
      end
    end
    drain();
    $display("x4 fill forwarding: %0d write pairs at gaps 1 to %0d, %0d reads, %0d flagged", trial,
             FWD_WINDOW + 1, host_reads, host_ue);
  endtask

  // Random x4 commands on a few codewords at one command per cycle
  task automatic test_random_x4(input int length);
    int banks[3] = '{0, 7, 0};
    int cols [3] = '{33, 33, 34};
    start_phase("x4 random");
    set_org(1'b1);
    for (int step = 0; step < length; step++) begin
      int   target = $urandom_range(2);
      bit   half = $urandom_range(1);
      key_t key = key_of(banks[target], cols[target]);
      int   choice = $urandom_range(99);
      if (choice < 4) begin
        // Quiet spell with an error or a mark planted on a settled codeword
        idle(6);
        if (can_read(key)) begin
          cw_kind_t kind = cw_kind_t'($urandom_range(NUM_KINDS - 1));
          plant(banks[target], cols[target], make_codeword(kind));
        end
      end else if (choice < 30 && can_read(key)) begin
        host_cmd(UOD_COP_RD, banks[target], cols[target], '0, '0, half);
      end else if (choice < 60) begin
        host_cmd(UOD_COP_WR, banks[target], cols[target], random_data(), 16'($urandom), half);
      end else begin
        logic [UOD_MASK_W-1:0] keep = $urandom_range(3) == 0 ? 16'h00FF : 16'($urandom);
        host_cmd(UOD_COP_WRM, banks[target], cols[target], random_data(), keep, half);
      end
    end
    idle(6);
    for (int target = 0; target < 3; target++) begin
      host_cmd(UOD_COP_RD, banks[target], cols[target], '0, '0, 1'b0);
      host_cmd(UOD_COP_RD, banks[target], cols[target], '0, '0, 1'b1);
    end
    drain();
    $display("x4 random: %0d commands, %0d reads, %0d corrected, %0d flagged", length, host_reads,
             host_corr, host_ue);
  endtask

  // Reset in mid-traffic, then a read in the first cycle after it ends
  task automatic test_reset();
    start_phase("reset");
    for (int step = 0; step < 6; step++) begin
      host_cmd(step % 2 ? UOD_COP_WR : UOD_COP_RD, step, 62, random_data(), '0);
    end
    @(negedge clk);
    rst_n            = 1'b0;
    cmd_col_valid_p2 = 1'b0;
    read_q.delete();
    write_q.delete();
    ecs_res_q.delete();
    wdata_sched.delete();
    log_sched.delete();
    read_qmark_q.delete();
    repeat (3) @(negedge clk);
    // Writes that were in flight are lost, so the model takes the array
    foreach (ref_cw[key]) ref_cw[key] = array_get(key);
    last_write.delete();
    fwd_last.delete();
    @(negedge clk);
    rst_n = 1'b1;
    issue(UOD_COP_RD, 1, 62, '0, '0);
    host_cmd(UOD_COP_WRM, 2, 62, random_data(), 16'h00FF);
    idle(5);
    host_cmd(UOD_COP_RD, 2, 62, '0, '0);
    drain();
    $display("reset: %0d reads after reset", host_reads);
  endtask

  // Checker test of both trees: every check-bit position, then random
  // positions and enables that change under random traffic, then the test
  // modes with both tests on. The monitor predicts every pulse.
  task automatic test_checkers();
    bit walking = 1'b1;
    start_phase("checkers");
    wr_fail_seen = 0;
    rd_fail_seen = 0;
    chk_test_wr  = 1'b1;
    for (int pos = UOD_DATA_W; pos < UOD_CW_W; pos++) begin
      chk_tpos = UOD_CWPOS_W'(pos);
      host_cmd(UOD_COP_WR, pos % UOD_NUM_BANKS, 50, random_data(), '0);
      host_cmd(UOD_COP_WRM, (pos + 1) % UOD_NUM_BANKS, 51, random_data(), 16'h0F0F);
    end
    drain();
    chk_test_wr = 1'b0;
    chk_test_rd = 1'b1;
    for (int pos = UOD_DATA_W; pos < UOD_CW_W; pos++) begin
      chk_tpos = UOD_CWPOS_W'(pos);
      host_cmd(UOD_COP_RD, pos % UOD_NUM_BANKS, 50, '0, '0);
    end
    drain();
    $display("checkers, check bits: %0d write and %0d read pulses", wr_fail_seen, rd_fail_seen);

    fork
      begin
        test_random_stream(600);
        walking = 1'b0;
      end
      while (walking) begin
        @(negedge clk);
        chk_test_wr = $urandom_range(3) != 0;
        chk_test_rd = $urandom_range(3) != 0;
        chk_tpos    = UOD_CWPOS_W'($urandom_range(UOD_CW_W + 8));
        if ($urandom_range(7) == 0) chk_tpos = 8'hFF;
      end
    join

    chk_test_wr = 1'b1;
    chk_test_rd = 1'b1;
    chk_tpos    = 8'd131;
    test_override();
    test_injection();
    chk_test_wr = 1'b0;
    chk_test_rd = 1'b0;
    drain();
    $display("checkers, all: %0d write and %0d read pulses", wr_fail_seen, rd_fail_seen);
  endtask

  // ==========================================================================
  // Self-test march ops
  // ==========================================================================

  localparam int MARCH_BANK = 9;
  localparam int MARCH_LOG_COL = 5;

  // Background of the march, bit i = inverse ^ (checkerboard & (r[0] ^ c[0] ^ i[0]))
  function automatic cw_t march_codeword(input int bank, input int col, input bit checkerboard,
                                         input bit inverse);
    cw_t result;
    for (int pos = 0; pos < UOD_CW_W; pos++) begin
      result[pos] = inverse ^ (checkerboard & (open_row[bank][0] ^ col[0] ^ pos[0]));
    end
    return result;
  endfunction

  // Pattern code on the column port: the alternate bit and the value of bit 0
  function automatic logic [UOD_BPAT_W-1:0] march_code(input int bank, input int col,
                                                       input bit checkerboard, input bit inverse);
    logic [UOD_BPAT_W-1:0] code;
    code[UOD_BPAT_ALT]   = checkerboard;
    code[UOD_BPAT_PHASE] = inverse ^ (checkerboard & (open_row[bank][0] ^ col[0]));
    return code;
  endfunction

  // One march op in this cycle: a raw read, a raw write four cycles later,
  // or both
  task automatic march_op(input int bank, input int col, input bit rd, input bit wr,
                          input bit checkerboard, input bit inverse);
    key_t key = key_of(bank, col);
    @(negedge clk);
    cmd_col_valid_p2 = 1'b0;
    bist_col_req     = 1'b1;
    bist_col_bank    = bank[UOD_BANK_W-1:0];
    bist_col_col     = col[UOD_COL_W-1:0];
    bist_col_rd      = rd;
    bist_col_wr      = wr;
    bist_col_pat     = march_code(bank, col, checkerboard, inverse);
    if (rd) begin
      cw_t       codeword = ref_get(key);
      decoded_t  decoded = model_decode(codeword);
      read_exp_t result;
      if (!can_read(key)) fail("testbench issued a march read inside the write-to-read window");
      result.due  = cycle + READ_DUE;
      result.data = decoded.corrected;
      result.corr = decoded.corr;
      result.ue   = decoded.ue;
      result.syn  = decoded.syn;
      result.chk  = codeword[UOD_CW_W-1:UOD_DATA_W];
      march_res_q.push_back(result);
      march_raw_q.push_back('{due: cycle + 1, codeword: codeword});
      march_reads++;
      march_flagged += decoded.corr || decoded.ue;
    end
    if (wr) begin
      write_exp_t write;
      write.due      = cycle + WRITE_DUE;
      write.key      = key;
      write.codeword = march_codeword(bank, col, checkerboard, inverse);
      write.altered  = 1'b1;
      write.raw      = 1'b1;
      write.row      = open_row[bank];
      write_q.push_back(write);
      ref_cw[key]     = write.codeword;
      last_write[key] = cycle;
      march_writes++;
      march_codes[bist_col_pat]++;
    end
  endtask

  // Every background is a codeword, so failing cells are planted between
  // the elements to give the reads something to correct or flag.
  function automatic void march_fault(input int bank, input int col, input int flips);
    cw_t codeword = ref_get(key_of(bank, col));
    int  first = $urandom_range(UOD_CW_W - 1);
    codeword[first] = ~codeword[first];
    if (flips > 1) codeword[(first+1+$urandom_range(UOD_CW_W-2))%UOD_CW_W] ^= 1'b1;
    plant(bank, col, codeword);
  endfunction

  // The three elements over every codeword of a row, one op a cycle. With
  // gaps set, every fourth read of the last element leaves a free cycle.
  task automatic march_row(input int bank, input bit checkerboard, input bit gaps);
    for (int col = 0; col < UOD_NUM_COLS; col++) march_op(bank, col, 1'b0, 1'b1, checkerboard, 1'b0);
    march_fault(bank, 3, 1);
    march_fault(bank, 8, 2);
    for (int col = 0; col < UOD_NUM_COLS; col++) march_op(bank, col, 1'b1, 1'b1, checkerboard, 1'b1);
    march_fault(bank, 12, 1);
    march_fault(bank, 20, 2);
    for (int col = 0; col < UOD_NUM_COLS; col++) begin
      march_op(bank, col, 1'b1, 1'b0, checkerboard, 1'b1);
      if (gaps && col % 4 == 3) idle();
    end
    idle();
  endtask

  // March rows under every test mode. Their reads reach neither the host
  // port, the capture registers nor the log, their writes are skipped by the
  // write check, set no written bit and take no armed injection.
  task automatic test_march();
    int   events_before;
    int   events_after;
    int   reads_before = march_reads;
    int   flagged_before = march_flagged;
    int   grants_before = ecs_grants;
    logic [UOD_LOG_ENTRY_W-1:0] entry;
    start_phase(model_x4 ? "x4 march" : "march");

    // Log entry on a codeword that the march overwrites
    idle();
    reg_log_clr = 1'b1;
    idle();
    reg_log_clr = 1'b0;
    begin
      cw_t codeword = model_encode(random_data(), MARK_NONE);
      codeword[17] = ~codeword[17];
      plant(MARCH_BANK, MARCH_LOG_COL, codeword);
      host_cmd(UOD_COP_RD, MARCH_BANK, MARCH_LOG_COL, '0, '0);
    end
    drain();
    reg_log_idx   = '0;
    events_before = int'(log_events);
    #1;
    if (events_before != 1 || !log_entry[UOD_LOG_F_VALID] || log_entry[UOD_LOG_F_WRITTEN] ||
        int'(log_entry[UOD_LOG_F_COL+:UOD_COL_W]) != MARCH_LOG_COL) begin
      fail($sformatf("log setup: %0d events, entry %h", events_before, log_entry));
    end

    // Override set and an injection armed through a whole row
    arm_injection(7, 0, 1'b0);
    reg_chk_ovr_val = 8'hC3;
    reg_chk_ovr_en  = 1'b1;
    march_row(MARCH_BANK, 1'b0, 1'b0);
    reg_chk_ovr_en = 1'b0;

    // ECS reads in the free cycles between march ops
    for (int col = 0; col < 8; col++) begin
      cw_t codeword = model_encode(random_data(), MARK_NONE);
      codeword[col*9] = ~codeword[col*9];
      plant(20, col, codeword);
      ecs_q.push_back('{bank: 20, col: col, stale: 1'b0, read_cw: '0});
    end
    march_row(MARCH_BANK + 1, 1'b1, 1'b1);

    // Checker test of both trees
    chk_test_wr = 1'b1;
    chk_test_rd = 1'b1;
    chk_tpos    = 8'd131;
    march_row(MARCH_BANK + 2, 1'b1, 1'b0);
    chk_test_wr = 1'b0;
    chk_test_rd = 1'b0;
    drain();

    #1;
    // The eight ECS reads found one flipped bit each and are the only events
    if (int'(log_events) != events_before + 8 || log_missed != '0 ||
        log_entry[UOD_LOG_F_WRITTEN]) begin
      fail($sformatf("log after the march: %0d events, %0d missed, entry %h", log_events,
                     log_missed, log_entry));
    end
    if (!reg_inj_arm) fail("armed injection taken by the march");
    if (ecs_grants - grants_before != 8) fail("ECS reads not granted between march ops");

    // The next host write takes the injection and sets the written bit
    host_cmd(UOD_COP_WR, MARCH_BANK, MARCH_LOG_COL, random_data(), '0);
    drain();
    #1;
    if (reg_inj_arm || !log_entry[UOD_LOG_F_WRITTEN]) begin
      fail($sformatf("host write after the march: arm %b, entry %h", reg_inj_arm, log_entry));
    end

    // Host reads of marched codewords, and a logged error after the march
    for (int col = 0; col < 4; col++) host_cmd(UOD_COP_RD, MARCH_BANK + 1, col, '0, '0);
    begin
      cw_t codeword = model_encode(random_data(), MARK_NONE);
      codeword[40] = ~codeword[40];
      idle();
      plant(MARCH_BANK + 3, 7, codeword);
      host_cmd(UOD_COP_RD, MARCH_BANK + 3, 7, '0, '0);
    end
    drain();
    events_after = int'(log_events);
    if (events_after <= events_before) fail("host read error after the march not logged");

    $display("%s: %0d reads (%0d flagged), %0d ECS grants, %0d log events", phase,
             march_reads - reads_before, march_flagged - flagged_before,
             ecs_grants - grants_before, events_after - events_before);
    if (march_flagged - flagged_before == 0) fail("no march read decoded as an error");
  endtask

  // Array against the model
  task automatic check_array();
    int compared = 0;
    foreach (ref_cw[key]) begin
      compared++;
      if (array_get(key) !== ref_cw[key]) begin
        fail($sformatf("array key %h holds %h, model %h", key, array_get(key), ref_cw[key]));
      end
    end
    foreach (array_mem[key]) begin
      if (!ref_cw.exists(key)) fail($sformatf("array key %h written behind the model", key));
    end
    $display("array: %0d codewords match the model", compared);
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) open_row[bank] = 17'(bank * 4099 + 7);
    load_tables();

    // Reset by an edge, so that flops from a random start state see it
    #1;
    $display("start state: host_rdata %h", host_rdata);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    test_singles();
    test_doubles();
    test_poison();
    test_alias_poison();
    test_forwarding_sweep();
    test_random_stream(3000);
    test_read_after_write();
    test_override();
    test_injection();
    test_injection_rearm();
    test_bypass();
    test_ecs(240);
    test_ecs_landing();
    test_mark_transitions();
    test_bypass_merge();
    test_mode_window();
    test_x4_reads();
    test_x4_fill();
    test_x4_fill_forwarding();
    test_x4_gap_sweep();
    test_random_x4(4000);
    test_ecs_landing();
    set_org(1'b0);
    test_checkers();
    test_march();
    set_org(1'b1);
    test_march();
    set_org(1'b0);
    $display("march: %0d writes, pattern codes %0d %0d %0d %0d", march_writes, march_codes[0],
             march_codes[1], march_codes[2], march_codes[3]);
    foreach (march_codes[code]) begin
      if (march_codes[code] == 0) fail($sformatf("no raw write with pattern code %0d", code));
    end
    test_reset();
    drain();
    check_array();

    $display("log addresses %0d checked, %0d forwarded, %0d qualified half marks", log_checks,
             log_fwd_seen, log_qmark_seen);
    if (log_checks < 1000 || log_fwd_seen < 50 || log_qmark_seen < 20) begin
      fail("fewer log checks, forwarded writes or half marks than planned");
    end
    $display("%0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
