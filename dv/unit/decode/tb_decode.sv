// ============================================================================
// tb_decode.sv
// Directed decode table and early-redirect tests
// ============================================================================

module tb_decode;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic [DecodeWidth-1:0] slot_valid;
  inst_slot_t             slot [DecodeWidth];
  logic                   slot_ready;
  logic [DecodeWidth-1:0] dec_valid;
  dec_uop_t               dec [DecodeWidth];
  logic                   dec_ready;
  logic                   redirect_valid;
  dec_redirect_t          redirect;
  logic [DecodeWidth-1:0] cf_valid;
  dec_cf_t                cf [DecodeWidth];
  logic                   flush_all;
  fetch_flush_t           fetch_flush;
  context_t               context_value;
  cfg_t                   cfg;

  flu_decode u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .slot_valid_i         (slot_valid),
    .slot_i               (slot),
    .slot_ready_o         (slot_ready),
    .dec_valid_o          (dec_valid),
    .dec_o                (dec),
    .dec_ready_i          (dec_ready),
    .dec_redirect_valid_o (redirect_valid),
    .dec_redirect_o       (redirect),
    .dec_cf_valid_o       (cf_valid),
    .dec_cf_o             (cf),
    .flush_all_i          (flush_all),
    .fetch_flush_i        (fetch_flush),
    .context_i            (context_value),
    .cfg_i                (cfg)
  );

  // The crack class of a ROM or vector uop is the sequencer's function of
  // the expected uop, which the sequencer test checks against its crack model
  uop_t                       class_uop;
  logic                       class_rom;
  flu_seq_pkg::crack_class_t  want_class;

  flu_seq_class u_want_class (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .uop_i   (class_uop),
    .rom_i   (class_rom),
    .class_o (want_class)
  );

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 200000) $fatal(1, "watchdog: test did not finish");
  end

  // --------------------------------------------------------------------------
  // Encoders (RISC-V base formats)
  // --------------------------------------------------------------------------

  localparam logic [6:0] LOAD = 7'h03, LOAD_FP = 7'h07, MISC_MEM = 7'h0f, OP_IMM = 7'h13;
  localparam logic [6:0] AUIPC = 7'h17, OP_IMM_32 = 7'h1b, STORE = 7'h23, STORE_FP = 7'h27;
  localparam logic [6:0] AMO = 7'h2f, OPR = 7'h33, LUI = 7'h37, OP_32 = 7'h3b;
  localparam logic [6:0] MADD = 7'h43, MSUB = 7'h47, NMSUB = 7'h4b, NMADD = 7'h4f;
  localparam logic [6:0] OP_FP = 7'h53, OP_V = 7'h57, BRANCH = 7'h63, JALR = 7'h67;
  localparam logic [6:0] JAL = 7'h6f, SYSTEM = 7'h73;

  function automatic logic [31:0] r_type(int funct7, int rs2, int rs1, int funct3, int rd,
                                         logic [6:0] opcode);
    return {7'(funct7), 5'(rs2), 5'(rs1), 3'(funct3), 5'(rd), opcode};
  endfunction

  function automatic logic [31:0] i_type(int imm, int rs1, int funct3, int rd,
                                         logic [6:0] opcode);
    return {12'(imm), 5'(rs1), 3'(funct3), 5'(rd), opcode};
  endfunction

  function automatic logic [31:0] s_type(int imm, int rs2, int rs1, int funct3,
                                         logic [6:0] opcode);
    logic [11:0] i;
    i = 12'(imm);
    return {i[11:5], 5'(rs2), 5'(rs1), 3'(funct3), i[4:0], opcode};
  endfunction

  function automatic logic [31:0] b_type(int imm, int rs2, int rs1, int funct3);
    logic [12:0] i;
    i = 13'(imm);
    return {i[12], i[10:5], 5'(rs2), 5'(rs1), 3'(funct3), i[4:1], i[11], BRANCH};
  endfunction

  function automatic logic [31:0] j_type(int imm, int rd);
    logic [20:0] i;
    i = 21'(imm);
    return {i[20], i[10:1], i[11], i[19:12], 5'(rd), JAL};
  endfunction

  function automatic logic [31:0] u_type(int imm20, int rd, logic [6:0] opcode);
    return {20'(imm20), 5'(rd), opcode};
  endfunction

  function automatic logic [31:0] r4_type(int rs3, int fmt, int rs2, int rs1, int rm, int rd,
                                          logic [6:0] opcode);
    return {5'(rs3), 2'(fmt), 5'(rs2), 5'(rs1), 3'(rm), 5'(rd), opcode};
  endfunction

  function automatic logic [31:0] v_arith(int funct6, int vm, int vs2, int vs1, int funct3,
                                          int vd);
    return {6'(funct6), 1'(vm), 5'(vs2), 5'(vs1), 3'(funct3), 5'(vd), OP_V};
  endfunction

  function automatic logic [31:0] v_mem(int nf, int mew, int mop, int vm, int field2, int rs1,
                                        int width, int vd, logic [6:0] opcode);
    return {3'(nf), 1'(mew), 2'(mop), 1'(vm), 5'(field2), 5'(rs1), 3'(width), 5'(vd), opcode};
  endfunction

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------

  localparam reg_t NONE = '{rclass: RC_NONE, idx: 6'd0};

  function automatic reg_t x(int n);
    return (n == 0) ? NONE : '{rclass: RC_INT, idx: 6'(n)};
  endfunction

  function automatic reg_t f(int n);
    return '{rclass: RC_FP, idx: 6'(n)};
  endfunction

  function automatic reg_t v(int n);
    return '{rclass: RC_VEC, idx: 6'(n)};
  endfunction

  // --------------------------------------------------------------------------
  // Slot driver
  // --------------------------------------------------------------------------

  localparam logic [47:0] BasePc = 48'h0000_8000_1000;

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic inst_slot_t make_slot(logic [31:0] inst, logic rvc, int offset);
    inst_slot_t s;
    s              = '0;
    s.inst         = rvc ? {16'b0, inst[15:0]} : inst;
    s.rvc          = rvc;
    s.ftq          = '{wrap: 1'b0, idx: 6'd5};
    s.offset       = offset_t'(offset);
    s.pc           = BasePc + 48'(2 * offset);
    s.fault        = FF_NONE;
    return s;
  endfunction

  task automatic idle_inputs();
    slot_valid = '0;
    for (int i = 0; i < DecodeWidth; i++) slot[i] = '0;
  endtask

  // The back end redirects after a fault uop, which ends the decode stop
  bit fault_out;

  task automatic trap_flush();
    @(negedge clk);
    flush_all = 1'b1;
    @(negedge clk);
    flush_all = 1'b0;
    fault_out = 1'b0;
  endtask

  // Sends one group and returns the registered output
  task automatic send_group(input inst_slot_t group [DecodeWidth], input int count,
                            output dec_uop_t result [DecodeWidth],
                            output logic [DecodeWidth-1:0] result_valid);
    if (fault_out) trap_flush();
    @(negedge clk);
    for (int i = 0; i < DecodeWidth; i++) begin
      slot[i]       = group[i];
      slot_valid[i] = (i < count);
    end
    do @(posedge clk); while (!slot_ready);
    @(negedge clk);
    idle_inputs();
    result       = dec;
    result_valid = dec_valid;
    for (int i = 0; i < DecodeWidth; i++) begin
      if (result_valid[i] && (result[i].uop.cls == CLS_FAULT)) fault_out = 1'b1;
    end
  endtask

  // Ends the squash that follows a redirect, as the FTQ's flush would
  task automatic flush_fetch();
    @(negedge clk);
    fetch_flush.valid = 1'b1;
    fetch_flush.all   = 1'b1;
    @(negedge clk);
    fetch_flush = '0;
  endtask

  function automatic uop_t base_uop(uop_class_e cls, logic [OpWidth-1:0] op, reg_t dst,
                                    reg_t src0, reg_t src1, reg_t src2, logic [31:0] imm);
    uop_t u;
    u           = '0;
    u.cls       = cls;
    u.op        = op;
    u.dst       = dst;
    u.src[0]    = src0;
    u.src[1]    = src1;
    u.src[2]    = src2;
    u.imm       = imm;
    u.crack_cnt = 5'd1;
    u.last      = 1'b1;
    u.mf_store  = (cls == CLS_STORE);
    return u;
  endfunction

  // Expected values are written from the uop and decode specification
  task automatic check_uop(input string name, input logic [31:0] inst, input logic rvc,
                           input uop_t expected, input logic rom = 1'b0,
                           input logic vec_crack = 1'b0, input logic vset = 1'b0);
    inst_slot_t      group [DecodeWidth];
    dec_uop_t        result [DecodeWidth];
    logic [DecodeWidth-1:0] result_valid;
    dec_uop_t        want;
    for (int i = 0; i < DecodeWidth; i++) group[i] = '0;
    group[0]  = make_slot(inst, rvc, 3);
    class_uop = expected;
    class_rom = rom;
    send_group(group, 1, result, result_valid);

    want           = '0;
    want.uop       = expected;
    want.crack     = (vec_crack || rom || vset) ? want_class : '0;
    want.uop.offset = offset_t'(3);
    want.uop.len32 = !rvc;
    want.ftq       = group[0].ftq;
    want.rom       = rom;
    want.vec_crack = vec_crack;
    want.vset      = vset;

    // An unpredicted jal redirects, cuts its entry and squashes until the
    // FTQ flush, which is played here after every case
    if (expected.cls == CLS_JUMP && expected.op == OP_JAL) want.entry_end = 1'b1;
    flush_fetch();

    checks++;
    if (result_valid !== 6'b000001 || result[0] !== want) begin
      errors++;
      $error("%s (%h): got valid %b uop %p, expected %p", name, inst, result_valid, result[0],
             want);
    end
  endtask

  task automatic check_op(input string name, input logic [31:0] inst, input uop_class_e cls,
                          input logic [OpWidth-1:0] op, input reg_t dst, input reg_t src0,
                          input reg_t src1, input logic [31:0] imm);
    check_uop(name, inst, 1'b0, base_uop(cls, op, dst, src0, src1, NONE, imm));
  endtask

  task automatic check_illegal(input string name, input logic [31:0] inst, input logic rvc);
    uop_t u;
    u          = base_uop(CLS_FAULT, OP_FAULT_ILLEGAL, NONE, NONE, NONE, NONE,
                          rvc ? {16'b0, inst[15:0]} : inst);
    u.tval_sel = TVAL_ENCODING;
    check_uop(name, inst, rvc, u);
  endtask

  // Compressed form against the uop of its expansion
  task automatic check_rvc(input string name, input logic [15:0] parcel, input uop_t expected,
                           input logic rom = 1'b0);
    check_uop(name, {16'b0, parcel}, 1'b1, expected, rom);
  endtask

  // --------------------------------------------------------------------------
  // Integer groups
  // --------------------------------------------------------------------------

  task automatic test_integer();
    uop_t u;

    check_op("addi", i_type(-3, 6, 0, 5, OP_IMM), CLS_ALU, OP_ADD, x(5), x(6), NONE, -32'sd3);
    check_op("nop", i_type(0, 0, 0, 0, OP_IMM), CLS_ALU, OP_ADD, NONE, NONE, NONE, 0);
    check_op("slti", i_type(2047, 1, 2, 2, OP_IMM), CLS_ALU, OP_SLT, x(2), x(1), NONE, 2047);
    check_op("sltiu", i_type(-1, 1, 3, 2, OP_IMM), CLS_ALU, OP_SLTU, x(2), x(1), NONE, -32'sd1);
    check_op("xori", i_type(-2048, 7, 4, 8, OP_IMM), CLS_ALU, OP_XOR, x(8), x(7), NONE,
             -32'sd2048);
    check_op("ori", i_type(5, 9, 6, 10, OP_IMM), CLS_ALU, OP_OR, x(10), x(9), NONE, 5);
    check_op("andi", i_type(255, 31, 7, 31, OP_IMM), CLS_ALU, OP_AND, x(31), x(31), NONE, 255);
    check_op("slli", i_type(63, 2, 1, 1, OP_IMM), CLS_ALU, OP_SLL, x(1), x(2), NONE, 63);
    check_op("srli", i_type(32, 2, 5, 1, OP_IMM), CLS_ALU, OP_SRL, x(1), x(2), NONE, 32);
    check_op("srai", i_type('h400 | 5, 2, 5, 1, OP_IMM), CLS_ALU, OP_SRA, x(1), x(2), NONE, 5);
    check_illegal("slli bad", i_type('h040 | 1, 2, 1, 1, OP_IMM), 1'b0);
    check_illegal("srai bad", i_type('h600 | 1, 2, 5, 1, OP_IMM), 1'b0);

    check_op("addiw", i_type(-7, 3, 0, 4, OP_IMM_32), CLS_ALU, OP_ADDW, x(4), x(3), NONE,
             -32'sd7);
    check_op("slliw", i_type(31, 3, 1, 4, OP_IMM_32), CLS_ALU, OP_SLLW, x(4), x(3), NONE, 31);
    check_op("srliw", i_type(7, 3, 5, 4, OP_IMM_32), CLS_ALU, OP_SRLW, x(4), x(3), NONE, 7);
    check_op("sraiw", i_type('h400 | 9, 3, 5, 4, OP_IMM_32), CLS_ALU, OP_SRAW, x(4), x(3), NONE,
             9);
    check_illegal("slliw shamt5", i_type(32, 3, 1, 4, OP_IMM_32), 1'b0);
    check_illegal("op-imm-32 f3=2", i_type(1, 3, 2, 4, OP_IMM_32), 1'b0);

    check_op("lui", u_type('hfffff, 12, LUI), CLS_ALU, OP_LUI, x(12), NONE, NONE, 32'hfffff000);
    check_op("auipc", u_type('h12345, 0, AUIPC), CLS_ALU, OP_AUIPC, NONE, NONE, NONE,
             32'h12345000);

    check_op("add", r_type(0, 3, 2, 0, 1, OPR), CLS_ALU, OP_ADD, x(1), x(2), x(3), 0);
    check_op("add x0 src", r_type(0, 0, 2, 0, 1, OPR), CLS_ALU, OP_ADD, x(1), x(2), NONE, 0);
    check_op("sub", r_type('h20, 3, 2, 0, 1, OPR), CLS_ALU, OP_SUB, x(1), x(2), x(3), 0);
    check_op("sll", r_type(0, 3, 2, 1, 1, OPR), CLS_ALU, OP_SLL, x(1), x(2), x(3), 0);
    check_op("slt", r_type(0, 3, 2, 2, 1, OPR), CLS_ALU, OP_SLT, x(1), x(2), x(3), 0);
    check_op("sltu", r_type(0, 3, 2, 3, 1, OPR), CLS_ALU, OP_SLTU, x(1), x(2), x(3), 0);
    check_op("xor", r_type(0, 3, 2, 4, 1, OPR), CLS_ALU, OP_XOR, x(1), x(2), x(3), 0);
    check_op("srl", r_type(0, 3, 2, 5, 1, OPR), CLS_ALU, OP_SRL, x(1), x(2), x(3), 0);
    check_op("sra", r_type('h20, 3, 2, 5, 1, OPR), CLS_ALU, OP_SRA, x(1), x(2), x(3), 0);
    check_op("or", r_type(0, 3, 2, 6, 1, OPR), CLS_ALU, OP_OR, x(1), x(2), x(3), 0);
    check_op("and", r_type(0, 3, 2, 7, 1, OPR), CLS_ALU, OP_AND, x(1), x(2), x(3), 0);
    check_illegal("sub f3=1", r_type('h20, 3, 2, 1, 1, OPR), 1'b0);
    check_illegal("op funct7=2", r_type('h02, 3, 2, 0, 1, OPR), 1'b0);

    for (int f3 = 0; f3 < 8; f3++) begin
      check_op($sformatf("muldiv f3=%0d", f3), r_type(1, 3, 2, f3, 1, OPR),
               (f3 < 4) ? CLS_MUL : CLS_DIV, OpWidth'(f3), x(1), x(2), x(3), 0);
    end

    check_op("addw", r_type(0, 3, 2, 0, 1, OP_32), CLS_ALU, OP_ADDW, x(1), x(2), x(3), 0);
    check_op("subw", r_type('h20, 3, 2, 0, 1, OP_32), CLS_ALU, OP_SUBW, x(1), x(2), x(3), 0);
    check_op("sllw", r_type(0, 3, 2, 1, 1, OP_32), CLS_ALU, OP_SLLW, x(1), x(2), x(3), 0);
    check_op("srlw", r_type(0, 3, 2, 5, 1, OP_32), CLS_ALU, OP_SRLW, x(1), x(2), x(3), 0);
    check_op("sraw", r_type('h20, 3, 2, 5, 1, OP_32), CLS_ALU, OP_SRAW, x(1), x(2), x(3), 0);
    check_op("mulw", r_type(1, 3, 2, 0, 1, OP_32), CLS_MUL, 10'h008, x(1), x(2), x(3), 0);
    check_op("divw", r_type(1, 3, 2, 4, 1, OP_32), CLS_DIV, 10'h00c, x(1), x(2), x(3), 0);
    check_op("divuw", r_type(1, 3, 2, 5, 1, OP_32), CLS_DIV, 10'h00d, x(1), x(2), x(3), 0);
    check_op("remw", r_type(1, 3, 2, 6, 1, OP_32), CLS_DIV, 10'h00e, x(1), x(2), x(3), 0);
    check_op("remuw", r_type(1, 3, 2, 7, 1, OP_32), CLS_DIV, 10'h00f, x(1), x(2), x(3), 0);
    check_illegal("mulhw", r_type(1, 3, 2, 1, 1, OP_32), 1'b0);
    check_illegal("sltw", r_type(0, 3, 2, 2, 1, OP_32), 1'b0);
    check_illegal("subw bad f3", r_type('h20, 3, 2, 1, 1, OP_32), 1'b0);
  endtask

  // --------------------------------------------------------------------------
  // Control transfers
  // --------------------------------------------------------------------------

  task automatic test_control();
    uop_t u;
    int   f3s[6] = '{0, 1, 4, 5, 6, 7};

    foreach (f3s[k]) begin
      u    = base_uop(CLS_BRANCH, OpWidth'(f3s[k]), NONE, x(8), x(9), NONE, -32'sd4096);
      u.cf = CF_BRANCH;
      check_uop($sformatf("branch f3=%0d", f3s[k]), b_type(-4096, 9, 8, f3s[k]), 1'b0, u);
    end
    u    = base_uop(CLS_BRANCH, 10'd0, NONE, x(8), NONE, NONE, 32'd4094);
    u.cf = CF_BRANCH;
    check_uop("beqz", b_type(4094, 0, 8, 0), 1'b0, u);
    check_illegal("branch f3=2", b_type(8, 1, 2, 2), 1'b0);
    check_illegal("branch f3=3", b_type(8, 1, 2, 3), 1'b0);

    u    = base_uop(CLS_JUMP, OP_JAL, x(1), NONE, NONE, NONE, 32'h000ffffe);
    u.cf = CF_CALL;
    check_uop("jal ra", j_type('hffffe, 1), 1'b0, u);
    u    = base_uop(CLS_JUMP, OP_JAL, x(5), NONE, NONE, NONE, -32'sd1048576);
    u.cf = CF_CALL;
    check_uop("jal t0", j_type(-1048576, 5), 1'b0, u);
    u    = base_uop(CLS_JUMP, OP_JAL, NONE, NONE, NONE, NONE, 32'd16);
    u.cf = CF_JUMP;
    check_uop("j", j_type(16, 0), 1'b0, u);
    u    = base_uop(CLS_JUMP, OP_JAL, x(7), NONE, NONE, NONE, 32'd16);
    u.cf = CF_JUMP;
    check_uop("jal t2", j_type(16, 7), 1'b0, u);

    u    = base_uop(CLS_JUMP, OP_JALR, NONE, x(1), NONE, NONE, 0);
    u.cf = CF_RET;
    check_uop("ret", i_type(0, 1, 0, 0, JALR), 1'b0, u);
    u    = base_uop(CLS_JUMP, OP_JALR, NONE, x(5), NONE, NONE, 8);
    u.cf = CF_RET;
    check_uop("ret t0", i_type(8, 5, 0, 0, JALR), 1'b0, u);
    u    = base_uop(CLS_JUMP, OP_JALR, x(1), x(6), NONE, NONE, -32'sd8);
    u.cf = CF_IND_CALL;
    check_uop("jalr ra", i_type(-8, 6, 0, 1, JALR), 1'b0, u);
    u    = base_uop(CLS_JUMP, OP_JALR, x(5), x(1), NONE, NONE, 0);
    u.cf = CF_IND_CALL;
    check_uop("jalr t0, ra", i_type(0, 1, 0, 5, JALR), 1'b0, u);
    u    = base_uop(CLS_JUMP, OP_JALR, NONE, x(6), NONE, NONE, 0);
    u.cf = CF_IND;
    check_uop("jr", i_type(0, 6, 0, 0, JALR), 1'b0, u);
    u    = base_uop(CLS_JUMP, OP_JALR, x(10), x(1), NONE, NONE, 0);
    u.cf = CF_IND;
    check_uop("jalr a0, ra", i_type(0, 1, 0, 10, JALR), 1'b0, u);
    check_illegal("jalr f3=1", i_type(0, 1, 1, 0, JALR), 1'b0);
  endtask

  // --------------------------------------------------------------------------
  // Memory
  // --------------------------------------------------------------------------

  task automatic test_memory();
    uop_t u;

    for (int f3 = 0; f3 < 7; f3++) begin
      check_op($sformatf("load f3=%0d", f3), i_type(-16, 2, f3, 11, LOAD), CLS_LOAD,
               OpWidth'(f3), x(11), x(2), NONE, -32'sd16);
    end
    check_op("load rd=x0", i_type(4, 2, 3, 0, LOAD), CLS_LOAD, 10'd3, NONE, x(2), NONE, 4);
    check_illegal("load f3=7", i_type(0, 2, 7, 1, LOAD), 1'b0);

    for (int f3 = 0; f3 < 4; f3++) begin
      check_op($sformatf("store f3=%0d", f3), s_type(-2048, 12, 13, f3, STORE), CLS_STORE,
               OpWidth'(f3), NONE, x(13), x(12), -32'sd2048);
    end
    check_op("sd x0", s_type(2047, 0, 13, 3, STORE), CLS_STORE, 10'd3, NONE, x(13), NONE, 2047);
    check_illegal("store f3=4", s_type(0, 1, 2, 4, STORE), 1'b0);

    check_op("flw", i_type(8, 2, 2, 0, LOAD_FP), CLS_LOAD, 10'h00a, f(0), x(2), NONE, 8);
    check_op("fld", i_type(8, 2, 3, 31, LOAD_FP), CLS_LOAD, 10'h00b, f(31), x(2), NONE, 8);
    check_op("fsw", s_type(-4, 7, 2, 2, STORE_FP), CLS_STORE, 10'h00a, NONE, x(2), f(7),
             -32'sd4);
    check_op("fsd", s_type(-4, 0, 2, 3, STORE_FP), CLS_STORE, 10'h00b, NONE, x(2), f(0),
             -32'sd4);
    check_illegal("flh", i_type(0, 2, 1, 1, LOAD_FP), 1'b0);
    check_illegal("flq", i_type(0, 2, 4, 1, LOAD_FP), 1'b0);
    check_illegal("fsq", s_type(0, 1, 2, 4, STORE_FP), 1'b0);

    // AMO: {aq, rl, funct5, funct3}
    check_op("lr.w", r_type(int'({5'b00010, 2'b10}), 0, 10, 2, 11, AMO), CLS_AMO,
             {1'b1, 1'b0, 5'b00010, 3'b010}, x(11), x(10), NONE, 0);
    check_illegal("lr.d rs2", r_type(int'({5'b00010, 2'b00}), 3, 10, 3, 11, AMO), 1'b0);
    check_op("sc.d", r_type(int'({5'b00011, 2'b01}), 12, 10, 3, 11, AMO), CLS_AMO,
             {1'b0, 1'b1, 5'b00011, 3'b011}, x(11), x(10), x(12), 0);
    begin
      logic [4:0] ops[9] = '{5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000,
                             5'b10100, 5'b11000, 5'b11100};
      foreach (ops[k]) begin
        check_op($sformatf("amo %b", ops[k]), r_type(int'({ops[k], 2'b11}), 12, 10, 2, 0, AMO),
                 CLS_AMO, {1'b1, 1'b1, ops[k], 3'b010}, NONE, x(10), x(12), 0);
      end
    end
    check_illegal("amo funct5", r_type(int'({5'b00101, 2'b00}), 12, 10, 2, 11, AMO), 1'b0);
    check_illegal("amo f3=0", r_type(int'({5'b00000, 2'b00}), 12, 10, 0, 11, AMO), 1'b0);
    check_illegal("amo f3=4", r_type(int'({5'b00000, 2'b00}), 12, 10, 4, 11, AMO), 1'b0);
  endtask

  // --------------------------------------------------------------------------
  // System and fences
  // --------------------------------------------------------------------------

  task automatic test_system();
    uop_t u;

    check_uop("ecall", 32'h00000073, 1'b0, base_uop(CLS_SYSTEM, OP_ECALL, NONE, NONE, NONE, NONE,
                                                    0), 1'b1);
    check_uop("ebreak", 32'h00100073, 1'b0, base_uop(CLS_SYSTEM, OP_EBREAK, NONE, NONE, NONE,
                                                     NONE, 0), 1'b1);
    check_uop("sret", 32'h10200073, 1'b0, base_uop(CLS_SYSTEM, OP_SRET, NONE, NONE, NONE, NONE,
                                                   0), 1'b1);
    check_uop("mret", 32'h30200073, 1'b0, base_uop(CLS_SYSTEM, OP_MRET, NONE, NONE, NONE, NONE,
                                                   0), 1'b1);
    check_uop("wfi", 32'h10500073, 1'b0, base_uop(CLS_SYSTEM, OP_WFI, NONE, NONE, NONE, NONE, 0),
              1'b1);
    check_uop("sfence.vma", r_type('h09, 12, 11, 0, 0, SYSTEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_SFENCE_VMA, NONE, x(11), x(12), NONE, 0), 1'b1);
    check_uop("sfence.vma x0", r_type('h09, 0, 0, 0, 0, SYSTEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_SFENCE_VMA, NONE, NONE, NONE, NONE, 0), 1'b1);
    check_illegal("sfence rd", r_type('h09, 0, 0, 0, 1, SYSTEM), 1'b0);
    check_illegal("uret", 32'h00200073, 1'b0);
    check_illegal("ecall rd", 32'h000000f3, 1'b0);
    check_illegal("hlv", i_type('h600, 1, 4, 2, SYSTEM), 1'b0);

    check_uop("csrrw", i_type('h300, 6, 1, 5, SYSTEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_CSRRW, x(5), x(6), NONE, NONE, {15'b0, 5'd6, 12'h300}),
              1'b1);
    check_uop("csrr", i_type('hc00, 0, 2, 7, SYSTEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_CSRRS, x(7), NONE, NONE, NONE, {15'b0, 5'd0, 12'hc00}),
              1'b1);
    check_uop("csrrc", i_type('h001, 9, 3, 0, SYSTEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_CSRRC, NONE, x(9), NONE, NONE, {15'b0, 5'd9, 12'h001}),
              1'b1);
    check_uop("csrrwi", i_type('h7ff, 31, 5, 4, SYSTEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_CSRRWI, x(4), NONE, NONE, NONE, {15'b0, 5'd31, 12'h7ff}),
              1'b1);
    check_uop("csrrsi", i_type('h800, 1, 6, 4, SYSTEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_CSRRSI, x(4), NONE, NONE, NONE, {15'b0, 5'd1, 12'h800}),
              1'b1);
    check_uop("csrrci", i_type('h5ff, 2, 7, 4, SYSTEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_CSRRCI, x(4), NONE, NONE, NONE, {15'b0, 5'd2, 12'h5ff}),
              1'b1);
    check_illegal("csrrci read-only", i_type('hfff, 2, 7, 4, SYSTEM), 1'b0);

    check_uop("fence", i_type('h0ff, 0, 0, 0, MISC_MEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_FENCE, NONE, NONE, NONE, NONE, 32'h0ff));
    check_uop("fence.tso", i_type('h833, 0, 0, 0, MISC_MEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_FENCE, NONE, NONE, NONE, NONE, 32'h833));
    check_uop("fence.i", i_type(0, 0, 1, 0, MISC_MEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_FENCE_I, NONE, NONE, NONE, NONE, 0), 1'b1);
    check_uop("fence.i fields", i_type(5, 3, 1, 2, MISC_MEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_FENCE_I, NONE, NONE, NONE, NONE, 0), 1'b1);
    check_illegal("misc-mem f3=2", i_type(0, 1, 2, 0, MISC_MEM), 1'b0);
  endtask

  // --------------------------------------------------------------------------
  // Privilege rules
  // --------------------------------------------------------------------------

  // Legal-at masks, from the table of static privilege rules
  localparam logic [2:0] AtM = 3'b100, AtS = 3'b010, AtU = 3'b001;
  localparam logic [2:0] AtAll = AtM | AtS | AtU, AtNone = 3'b000;

  int unsigned priv_illegal_seen = 0;

  // One instruction at M, S and U: the legal uop where the mask allows it,
  // else the illegal-instruction fault uop with the encoding as tval
  task automatic priv_case(input string name, input logic [31:0] inst, input logic rvc,
                           input uop_t legal_uop, input logic [2:0] legal_at);
    priv_e levels [3] = '{PRIV_M, PRIV_S, PRIV_U};
    for (int level = 0; level < 3; level++) begin
      context_value.priv = levels[level];
      if (legal_at[2-level]) begin
        check_uop($sformatf("%s at %s", name, levels[level].name()), inst, rvc, legal_uop, 1'b1);
      end else begin
        check_illegal($sformatf("%s at %s", name, levels[level].name()), inst, rvc);
        priv_illegal_seen++;
      end
    end
    context_value.priv = PRIV_M;
  endtask

  function automatic uop_t csr_uop(logic [OpWidth-1:0] op, int csr, int rs1, int rd);
    reg_t source;
    source = (op inside {OP_CSRRWI, OP_CSRRSI, OP_CSRRCI}) ? NONE : x(rs1);
    return base_uop(CLS_SYSTEM, op, x(rd), source, NONE, NONE,
                    {15'b0, 5'(rs1), 12'(csr)});
  endfunction

  task automatic test_privilege();
    priv_case("mret", 32'h30200073, 1'b0,
              base_uop(CLS_SYSTEM, OP_MRET, NONE, NONE, NONE, NONE, 0), AtM);
    priv_case("sret", 32'h10200073, 1'b0,
              base_uop(CLS_SYSTEM, OP_SRET, NONE, NONE, NONE, NONE, 0), AtM | AtS);
    priv_case("wfi", 32'h10500073, 1'b0,
              base_uop(CLS_SYSTEM, OP_WFI, NONE, NONE, NONE, NONE, 0), AtM | AtS);
    priv_case("sfence.vma", r_type('h09, 12, 11, 0, 0, SYSTEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_SFENCE_VMA, NONE, x(11), x(12), NONE, 0), AtM | AtS);
    priv_case("sfence.vma x0", r_type('h09, 0, 0, 0, 0, SYSTEM), 1'b0,
              base_uop(CLS_SYSTEM, OP_SFENCE_VMA, NONE, NONE, NONE, NONE, 0), AtM | AtS);
    priv_case("ecall", 32'h00000073, 1'b0,
              base_uop(CLS_SYSTEM, OP_ECALL, NONE, NONE, NONE, NONE, 0), AtAll);
    priv_case("ebreak", 32'h00100073, 1'b0,
              base_uop(CLS_SYSTEM, OP_EBREAK, NONE, NONE, NONE, NONE, 0), AtAll);
    priv_case("c.ebreak", 32'h00009002, 1'b1,
              base_uop(CLS_SYSTEM, OP_EBREAK, NONE, NONE, NONE, NONE, 0), AtAll);

    // Lowest privilege from CSR number bits [9:8]
    priv_case("csrrw mstatus", i_type('h300, 6, 1, 5, SYSTEM), 1'b0,
              csr_uop(OP_CSRRW, 'h300, 6, 5), AtM);
    priv_case("csrr mscratch", i_type('h340, 0, 2, 5, SYSTEM), 1'b0,
              csr_uop(OP_CSRRS, 'h340, 0, 5), AtM);
    priv_case("csrrs sstatus", i_type('h100, 3, 2, 5, SYSTEM), 1'b0,
              csr_uop(OP_CSRRS, 'h100, 3, 5), AtM | AtS);
    priv_case("csrrw satp", i_type('h180, 7, 1, 0, SYSTEM), 1'b0,
              csr_uop(OP_CSRRW, 'h180, 7, 0), AtM | AtS);
    priv_case("csrr hstatus", i_type('h600, 0, 2, 5, SYSTEM), 1'b0,
              csr_uop(OP_CSRRS, 'h600, 0, 5), AtM);
    priv_case("csrrw vsscratch", i_type('h240, 4, 1, 5, SYSTEM), 1'b0,
              csr_uop(OP_CSRRW, 'h240, 4, 5), AtM);
    priv_case("csrr dpc", i_type('h7b1, 0, 2, 5, SYSTEM), 1'b0,
              csr_uop(OP_CSRRS, 'h7b1, 0, 5), AtM);
    priv_case("csrrw fflags", i_type('h001, 9, 1, 8, SYSTEM), 1'b0,
              csr_uop(OP_CSRRW, 'h001, 9, 8), AtAll);
    priv_case("csrrsi vstart", i_type('h008, 3, 6, 8, SYSTEM), 1'b0,
              csr_uop(OP_CSRRSI, 'h008, 3, 8), AtAll);

    // Read-only CSRs, number bits [11:10] = 11: reads pass, writes never do
    priv_case("csrr cycle", i_type('hc00, 0, 2, 7, SYSTEM), 1'b0,
              csr_uop(OP_CSRRS, 'hc00, 0, 7), AtAll);
    priv_case("csrrc cycle x0", i_type('hc00, 0, 3, 7, SYSTEM), 1'b0,
              csr_uop(OP_CSRRC, 'hc00, 0, 7), AtAll);
    priv_case("csrrsi cycle 0", i_type('hc01, 0, 6, 7, SYSTEM), 1'b0,
              csr_uop(OP_CSRRSI, 'hc01, 0, 7), AtAll);
    priv_case("csrrci instret 0", i_type('hc02, 0, 7, 7, SYSTEM), 1'b0,
              csr_uop(OP_CSRRCI, 'hc02, 0, 7), AtAll);
    priv_case("csrrs cycle x5", i_type('hc00, 5, 2, 0, SYSTEM), 1'b0,
              csr_uop(OP_CSRRS, 'hc00, 5, 0), AtNone);
    priv_case("csrrc time x1", i_type('hc01, 1, 3, 2, SYSTEM), 1'b0,
              csr_uop(OP_CSRRC, 'hc01, 1, 2), AtNone);
    priv_case("csrrw cycle x0", i_type('hc00, 0, 1, 0, SYSTEM), 1'b0,
              csr_uop(OP_CSRRW, 'hc00, 0, 0), AtNone);
    priv_case("csrrwi cycle 0", i_type('hc00, 0, 5, 0, SYSTEM), 1'b0,
              csr_uop(OP_CSRRWI, 'hc00, 0, 0), AtNone);
    priv_case("csrrsi cycle 1", i_type('hc00, 1, 6, 4, SYSTEM), 1'b0,
              csr_uop(OP_CSRRSI, 'hc00, 1, 4), AtNone);
    priv_case("csrrci time 2", i_type('hc01, 2, 7, 4, SYSTEM), 1'b0,
              csr_uop(OP_CSRRCI, 'hc01, 2, 4), AtNone);
    priv_case("csrr mhartid", i_type('hf14, 0, 2, 4, SYSTEM), 1'b0,
              csr_uop(OP_CSRRS, 'hf14, 0, 4), AtM);
    priv_case("csrrw mhartid", i_type('hf14, 2, 1, 4, SYSTEM), 1'b0,
              csr_uop(OP_CSRRW, 'hf14, 2, 4), AtNone);
    priv_case("csrr 0xd00", i_type('hd00, 0, 2, 4, SYSTEM), 1'b0,
              csr_uop(OP_CSRRS, 'hd00, 0, 4), AtM | AtS);

    // A privilege fault inside a group leaves the older slots and the ROM
    // flag of a legal system uop alone, and the slots behind it are dropped
    begin
      inst_slot_t             group [DecodeWidth];
      dec_uop_t               result [DecodeWidth];
      logic [DecodeWidth-1:0] result_valid;
      for (int i = 0; i < DecodeWidth; i++) group[i] = make_slot(32'h0000_0013, 1'b0, 2 * i);
      group[1] = make_slot(i_type('hc00, 0, 2, 7, SYSTEM), 1'b0, 2);
      group[2] = make_slot(32'h3020_0073, 1'b0, 4);
      group[4] = make_slot(i_type('h100, 3, 1, 5, SYSTEM), 1'b0, 8);
      context_value.priv = PRIV_U;
      send_group(group, 6, result, result_valid);
      checks++;
      if (result_valid !== 6'b000111 ||
          result[2].uop.op !== OP_FAULT_ILLEGAL || result[2].rom !== 1'b0 ||
          result[2].uop.imm !== 32'h3020_0073 || result[2].crack !== '0 ||
          result[2].uop.tval_sel !== TVAL_ENCODING ||
          result[1].uop.op !== OP_CSRRS || result[1].rom !== 1'b1 ||
          result[0].uop.cls !== CLS_ALU) begin
        errors++;
        $error("privilege group at U: valid %b uops %p", result_valid, result);
      end
      trap_flush();
      context_value.priv = PRIV_M;
    end
    $display("privilege faults checked: %0d", priv_illegal_seen);
  endtask

  // --------------------------------------------------------------------------
  // Floating point
  // --------------------------------------------------------------------------

  task automatic fp_check(input string name, input logic [31:0] inst, input uop_class_e cls,
                          input logic [OpWidth-1:0] op, input reg_t dst, input reg_t src0,
                          input reg_t src1, input reg_t src2);
    uop_t u;
    u    = base_uop(cls, op, dst, src0, src1, src2, {27'b0, inst[24:20]});
    u.rm = inst[14:12];
    check_uop(name, inst, 1'b0, u);
  endtask

  task automatic test_float();
    fp_check("fadd.s dyn", r_type('h00, 3, 2, 7, 1, OP_FP), CLS_FPU, 10'h000, f(1), f(2), f(3),
             NONE);
    fp_check("fsub.d rne", r_type('h05, 3, 2, 0, 1, OP_FP), CLS_FPU, 10'h005, f(1), f(2), f(3),
             NONE);
    fp_check("fmul.d", r_type('h09, 3, 2, 4, 1, OP_FP), CLS_FPU, 10'h009, f(1), f(2), f(3),
             NONE);
    fp_check("fdiv.d", r_type('h0d, 3, 2, 1, 1, OP_FP), CLS_FDIV, 10'h00d, f(1), f(2), f(3),
             NONE);
    fp_check("fsqrt.s", r_type('h2c, 0, 2, 7, 1, OP_FP), CLS_FDIV, 10'h02c, f(1), f(2), NONE,
             NONE);
    check_illegal("fadd rm=5", r_type('h00, 3, 2, 5, 1, OP_FP), 1'b0);
    check_illegal("fadd rm=6", r_type('h01, 3, 2, 6, 1, OP_FP), 1'b0);
    check_illegal("fadd.h", r_type('h02, 3, 2, 0, 1, OP_FP), 1'b0);
    check_illegal("fadd.q", r_type('h03, 3, 2, 0, 1, OP_FP), 1'b0);
    check_illegal("fsqrt rs2", r_type('h2c, 1, 2, 0, 1, OP_FP), 1'b0);
    fp_check("fsgnj.s", r_type('h10, 3, 2, 0, 1, OP_FP), CLS_FPU, 10'h010, f(1), f(2), f(3),
             NONE);
    fp_check("fsgnjx.d", r_type('h11, 3, 2, 2, 1, OP_FP), CLS_FPU, 10'h011, f(1), f(2), f(3),
             NONE);
    check_illegal("fsgnj f3=3", r_type('h10, 3, 2, 3, 1, OP_FP), 1'b0);
    fp_check("fmax.d", r_type('h15, 3, 2, 1, 1, OP_FP), CLS_FPU, 10'h015, f(1), f(2), f(3),
             NONE);
    check_illegal("fmin f3=2", r_type('h14, 3, 2, 2, 1, OP_FP), 1'b0);
    fp_check("fcvt.s.d", r_type('h20, 1, 2, 7, 1, OP_FP), CLS_FPU, 10'h020, f(1), f(2), NONE,
             NONE);
    fp_check("fcvt.d.s", r_type('h21, 0, 2, 0, 1, OP_FP), CLS_FPU, 10'h021, f(1), f(2), NONE,
             NONE);
    check_illegal("fcvt.s.s", r_type('h20, 0, 2, 0, 1, OP_FP), 1'b0);
    fp_check("feq.d", r_type('h51, 3, 2, 2, 10, OP_FP), CLS_FPU, 10'h051, x(10), f(2), f(3),
             NONE);
    fp_check("flt.s x0", r_type('h50, 3, 2, 1, 0, OP_FP), CLS_FPU, 10'h050, NONE, f(2), f(3),
             NONE);
    check_illegal("fle f3=3", r_type('h50, 3, 2, 3, 1, OP_FP), 1'b0);
    fp_check("fcvt.w.s", r_type('h60, 0, 2, 1, 10, OP_FP), CLS_FPU, 10'h060, x(10), f(2), NONE,
             NONE);
    fp_check("fcvt.lu.d", r_type('h61, 3, 2, 7, 10, OP_FP), CLS_FPU, 10'h061, x(10), f(2), NONE,
             NONE);
    check_illegal("fcvt.w.s rs2=4", r_type('h60, 4, 2, 1, 10, OP_FP), 1'b0);
    fp_check("fcvt.s.l", r_type('h68, 2, 11, 0, 1, OP_FP), CLS_FPU, 10'h068, f(1), x(11), NONE,
             NONE);
    fp_check("fcvt.d.w x0", r_type('h69, 0, 0, 0, 1, OP_FP), CLS_FPU, 10'h069, f(1), NONE, NONE,
             NONE);
    fp_check("fmv.x.w", r_type('h70, 0, 2, 0, 10, OP_FP), CLS_FPU, 10'h170, x(10), f(2), NONE,
             NONE);
    fp_check("fmv.x.d", r_type('h71, 0, 2, 0, 10, OP_FP), CLS_FPU, 10'h171, x(10), f(2), NONE,
             NONE);
    fp_check("fclass.d", r_type('h71, 0, 2, 1, 10, OP_FP), CLS_FPU, 10'h071, x(10), f(2), NONE,
             NONE);
    check_illegal("fclass rs2", r_type('h71, 1, 2, 1, 10, OP_FP), 1'b0);
    fp_check("fmv.d.x", r_type('h79, 0, 11, 0, 1, OP_FP), CLS_FPU, 10'h079, f(1), x(11), NONE,
             NONE);
    check_illegal("fmv.w.x f3=1", r_type('h78, 0, 11, 1, 1, OP_FP), 1'b0);
    check_illegal("op-fp funct5", r_type('h30, 0, 11, 0, 1, OP_FP), 1'b0);

    fp_check("fmadd.s", r4_type(4, 0, 3, 2, 7, 1, MADD), CLS_FPU, 10'h080, f(1), f(2), f(3),
             f(4));
    fp_check("fmsub.d", r4_type(4, 1, 3, 2, 0, 1, MSUB), CLS_FPU, 10'h085, f(1), f(2), f(3),
             f(4));
    fp_check("fnmsub.s", r4_type(4, 0, 3, 2, 0, 1, NMSUB), CLS_FPU, 10'h088, f(1), f(2), f(3),
             f(4));
    fp_check("fnmadd.d", r4_type(31, 1, 30, 29, 4, 0, NMADD), CLS_FPU, 10'h08d, f(0), f(29),
             f(30), f(31));
    check_illegal("fmadd.h", r4_type(4, 2, 3, 2, 0, 1, MADD), 1'b0);
    check_illegal("fmadd rm=6", r4_type(4, 0, 3, 2, 6, 1, MADD), 1'b0);
  endtask

  // --------------------------------------------------------------------------
  // Vector
  // --------------------------------------------------------------------------

  task automatic vec_check(input string name, input logic [31:0] inst, input uop_class_e cls,
                           input logic [OpWidth-1:0] op, input reg_t dst, input reg_t src0,
                           input reg_t src1, input reg_t src2, input logic [31:0] imm);
    uop_t u;
    u        = base_uop(cls, op, dst, src0, src1, src2, imm);
    u.vec.vm = inst[25];
    if (cls == CLS_VMEM) begin
      u.vec.nf  = inst[31:29];
      u.vec.eew = inst[14:12];
    end
    check_uop(name, inst, 1'b0, u, 1'b0, 1'b1, 1'b0);
  endtask

  function automatic logic [OpWidth-1:0] vop(int funct3, int funct6);
    return {1'b0, 3'(funct3), 6'(funct6)};
  endfunction

  task automatic test_vector();
    uop_t u;

    // Configuration
    u = base_uop(CLS_VSET, OP_VSETVLI, x(5), x(10), NONE, NONE, 32'h0d3);
    check_uop("vsetvli", {1'b0, 11'h0d3, 5'd10, 3'b111, 5'd5, OP_V}, 1'b0, u, 1'b0, 1'b0, 1'b1);
    u = base_uop(CLS_VSET, OP_VSETVLI, NONE, NONE, NONE, NONE, 32'h7ff);
    check_uop("vsetvli x0", {1'b0, 11'h7ff, 5'd0, 3'b111, 5'd0, OP_V}, 1'b0, u, 1'b0, 1'b0,
              1'b1);
    u = base_uop(CLS_VSET, OP_VSETIVLI, x(6), NONE, NONE, NONE, {17'b0, 5'd17, 10'h0c2});
    check_uop("vsetivli", {2'b11, 10'h0c2, 5'd17, 3'b111, 5'd6, OP_V}, 1'b0, u, 1'b0, 1'b0,
              1'b1);
    u = base_uop(CLS_VSET, OP_VSETVL, x(6), x(7), x(8), NONE, 0);
    check_uop("vsetvl", {7'b1000000, 5'd8, 5'd7, 3'b111, 5'd6, OP_V}, 1'b0, u, 1'b0, 1'b0, 1'b1);
    check_illegal("vsetvl bad", {7'b1000010, 5'd8, 5'd7, 3'b111, 5'd6, OP_V}, 1'b0);

    // Arithmetic
    vec_check("vadd.vv", v_arith('b000000, 1, 2, 3, 0, 4), CLS_VALU, vop(0, 0), v(4), v(3), v(2),
              v(4), 3);
    vec_check("vadd.vx masked", v_arith('b000000, 0, 2, 11, 4, 4), CLS_VALU, vop(4, 0), v(4),
              x(11), v(2), v(4), 11);
    vec_check("vadd.vi -1", v_arith('b000000, 1, 2, 31, 3, 4), CLS_VALU, vop(3, 0), v(4), NONE,
              v(2), v(4), 32'hffffffff);
    vec_check("vsll.vi 31", v_arith('b100101, 1, 2, 31, 3, 4), CLS_VALU, vop(3, 'b100101), v(4),
              NONE, v(2), v(4), 31);
    vec_check("vslidedown.vi", v_arith('b001111, 1, 2, 16, 3, 4), CLS_VALU, vop(3, 'b001111),
              v(4), NONE, v(2), v(4), 16);
    vec_check("vrsub.vi", v_arith('b000011, 1, 2, 16, 3, 4), CLS_VALU, vop(3, 'b000011), v(4),
              NONE, v(2), v(4), 32'hfffffff0);
    vec_check("vmv.x.s", v_arith('b010000, 1, 2, 0, 2, 10), CLS_VALU, vop(2, 'b010000), x(10),
              NONE, v(2), NONE, 0);
    vec_check("vcpop.m", v_arith('b010000, 0, 2, 16, 2, 10), CLS_VALU, vop(2, 'b010000), x(10),
              NONE, v(2), NONE, 16);
    check_illegal("vmv.x.s masked", v_arith('b010000, 0, 2, 0, 2, 10), 1'b0);
    check_illegal("vwxunary0 vs1=1", v_arith('b010000, 1, 2, 1, 2, 10), 1'b0);
    vec_check("vfmv.f.s", v_arith('b010000, 1, 2, 0, 1, 10), CLS_VALU, vop(1, 'b010000), f(10),
              NONE, v(2), NONE, 0);
    vec_check("vmv.s.x", v_arith('b010000, 1, 0, 12, 6, 8), CLS_VALU, vop(6, 'b010000), v(8),
              x(12), NONE, v(8), 12);
    check_illegal("vmv.s.x vs2", v_arith('b010000, 1, 1, 12, 6, 8), 1'b0);
    vec_check("vfmv.s.f", v_arith('b010000, 1, 0, 12, 5, 8), CLS_VALU, vop(5, 'b010000), v(8),
              f(12), NONE, v(8), 12);
    vec_check("vmv.v.x", v_arith('b010111, 1, 0, 12, 4, 8), CLS_VALU, vop(4, 'b010111), v(8),
              x(12), NONE, v(8), 12);
    vec_check("vmv.v.v", v_arith('b010111, 1, 0, 3, 0, 8), CLS_VALU, vop(0, 'b010111), v(8),
              v(3), NONE, v(8), 3);
    vec_check("vmerge.vim", v_arith('b010111, 0, 9, 3, 3, 8), CLS_VALU, vop(3, 'b010111), v(8),
              NONE, v(9), v(8), 3);
    check_illegal("vmv.v.i vs2", v_arith('b010111, 1, 9, 3, 3, 8), 1'b0);
    vec_check("vfmv.v.f", v_arith('b010111, 1, 0, 7, 5, 8), CLS_VALU, vop(5, 'b010111), v(8),
              f(7), NONE, v(8), 7);
    vec_check("vadc.vvm", v_arith('b010000, 0, 2, 3, 0, 4), CLS_VALU, vop(0, 'b010000), v(4),
              v(3), v(2), v(4), 3);
    check_illegal("vadc vm=1", v_arith('b010000, 1, 2, 3, 0, 4), 1'b0);
    check_illegal("vsbc vm=1", v_arith('b010010, 1, 2, 3, 4, 4), 1'b0);
    vec_check("vmadc vm=1", v_arith('b010001, 1, 2, 3, 0, 4), CLS_VALU, vop(0, 'b010001), v(4),
              v(3), v(2), v(4), 3);
    vec_check("vmand.mm", v_arith('b011001, 1, 2, 3, 2, 4), CLS_VALU, vop(2, 'b011001), v(4),
              v(3), v(2), v(4), 3);
    check_illegal("vmand vm=0", v_arith('b011001, 0, 2, 3, 2, 4), 1'b0);
    check_illegal("vcompress vm=0", v_arith('b010111, 0, 2, 3, 2, 4), 1'b0);
    vec_check("vzext.vf2", v_arith('b010010, 1, 2, 6, 2, 4), CLS_VALU, vop(2, 'b010010), v(4),
              NONE, v(2), v(4), 6);
    check_illegal("vxunary0 vs1=1", v_arith('b010010, 1, 2, 1, 2, 4), 1'b0);
    vec_check("vid.v", v_arith('b010100, 1, 0, 17, 2, 4), CLS_VALU, vop(2, 'b010100), v(4),
              NONE, NONE, v(4), 17);
    check_illegal("vid.v vs2", v_arith('b010100, 1, 1, 17, 2, 4), 1'b0);
    vec_check("viota.m", v_arith('b010100, 0, 5, 16, 2, 4), CLS_VALU, vop(2, 'b010100), v(4),
              NONE, v(5), v(4), 16);
    check_illegal("vmunary0 vs1=4", v_arith('b010100, 1, 5, 4, 2, 4), 1'b0);
    vec_check("vfcvt.f.x.v", v_arith('b010010, 1, 5, 3, 1, 4), CLS_VALU, vop(1, 'b010010), v(4),
              NONE, v(5), v(4), 3);
    check_illegal("vfunary0 vs1=4", v_arith('b010010, 1, 5, 4, 1, 4), 1'b0);
    check_illegal("vfunary0 vs1=24", v_arith('b010010, 1, 5, 24, 1, 4), 1'b0);
    vec_check("vfclass.v", v_arith('b010011, 1, 5, 16, 1, 4), CLS_VALU, vop(1, 'b010011), v(4),
              NONE, v(5), v(4), 16);
    check_illegal("vfunary1 vs1=1", v_arith('b010011, 1, 5, 1, 1, 4), 1'b0);
    vec_check("vfadd.vf", v_arith('b000000, 1, 5, 3, 5, 4), CLS_VALU, vop(5, 0), v(4), f(3), v(5),
              v(4), 3);
    vec_check("vwmaccus.vx", v_arith('b111110, 1, 5, 3, 6, 4), CLS_VALU, vop(6, 'b111110), v(4),
              x(3), v(5), v(4), 3);
    check_illegal("vwmaccus.vv", v_arith('b111110, 1, 5, 3, 2, 4), 1'b0);
    vec_check("vmv2r.v", v_arith('b100111, 1, 6, 1, 3, 4), CLS_VALU, vop(3, 'b100111), v(4),
              NONE, v(6), v(4), 1);
    check_illegal("vmv3r.v", v_arith('b100111, 1, 6, 2, 3, 4), 1'b0);
    check_illegal("opivv 001101", v_arith('b001101, 1, 2, 3, 0, 4), 1'b0);
    check_illegal("opivi 000010", v_arith('b000010, 1, 2, 3, 3, 4), 1'b0);
    check_illegal("opmvx 000000", v_arith('b000000, 1, 2, 3, 6, 4), 1'b0);
    check_illegal("opfvv 111001", v_arith('b111001, 1, 2, 3, 1, 4), 1'b0);

    // Memory: op = {store, mop, umop}
    vec_check("vle32.v", v_mem(0, 0, 0, 1, 0, 10, 6, 4, LOAD_FP), CLS_VMEM, 10'h000, v(4), x(10),
              NONE, v(4), 0);
    vec_check("vse64.v", v_mem(0, 0, 0, 0, 0, 10, 7, 4, STORE_FP), CLS_VMEM, 10'h080, NONE,
              x(10), NONE, v(4), 0);
    vec_check("vlse8.v", v_mem(0, 0, 2, 1, 11, 10, 0, 4, LOAD_FP), CLS_VMEM, 10'h040, v(4),
              x(10), x(11), v(4), 0);
    vec_check("vluxei16.v", v_mem(0, 0, 1, 1, 8, 10, 5, 4, LOAD_FP), CLS_VMEM, 10'h020, v(4),
              x(10), v(8), v(4), 0);
    vec_check("vsoxseg3ei32.v", v_mem(2, 0, 3, 1, 8, 10, 6, 4, STORE_FP), CLS_VMEM, 10'h0e0,
              NONE, x(10), v(8), v(4), 0);
    vec_check("vl2re16.v", v_mem(1, 0, 0, 1, 8, 10, 5, 4, LOAD_FP), CLS_VMEM, 10'h008, v(4),
              x(10), NONE, v(4), 0);
    check_illegal("vl3re", v_mem(2, 0, 0, 1, 8, 10, 5, 4, LOAD_FP), 1'b0);
    check_illegal("vl1re masked", v_mem(0, 0, 0, 0, 8, 10, 5, 4, LOAD_FP), 1'b0);
    vec_check("vs8r.v", v_mem(7, 0, 0, 1, 8, 10, 0, 8, STORE_FP), CLS_VMEM, 10'h088, NONE, x(10),
              NONE, v(8), 0);
    check_illegal("vs1r width", v_mem(0, 0, 0, 1, 8, 10, 5, 8, STORE_FP), 1'b0);
    vec_check("vlm.v", v_mem(0, 0, 0, 1, 11, 10, 0, 4, LOAD_FP), CLS_VMEM, 10'h00b, v(4), x(10),
              NONE, v(4), 0);
    check_illegal("vlm.v width", v_mem(0, 0, 0, 1, 11, 10, 6, 4, LOAD_FP), 1'b0);
    vec_check("vle8ff.v", v_mem(0, 0, 0, 0, 16, 0, 0, 4, LOAD_FP), CLS_VMEM, 10'h010, v(4), NONE,
              NONE, v(4), 0);
    check_illegal("vse ff", v_mem(0, 0, 0, 1, 16, 10, 0, 4, STORE_FP), 1'b0);
    check_illegal("vle mew", v_mem(0, 1, 0, 1, 0, 10, 0, 4, LOAD_FP), 1'b0);
    check_illegal("vle umop 1", v_mem(0, 0, 0, 1, 1, 10, 0, 4, LOAD_FP), 1'b0);
  endtask

  // --------------------------------------------------------------------------
  // Compressed
  // --------------------------------------------------------------------------

  task automatic test_compressed();
    uop_t u;

    // Quadrant 0: c.addi4spn a0, sp, 1020
    check_rvc("c.addi4spn", 16'b000_11111111_010_00, base_uop(CLS_ALU, OP_ADD, x(10), x(2), NONE,
                                                             NONE, 32'd1020));
    check_illegal("c.addi4spn 0", 32'h0000_0004, 1'b1);
    check_illegal("c 0x0000", 32'h0000_0000, 1'b1);
    // c.fld fs1, 8(a1): uimm[5:3]=001
    check_rvc("c.fld", 16'b001_001_011_00_001_00, base_uop(CLS_LOAD, 10'h00b, f(9), x(11), NONE,
                                                          NONE, 32'd8));
    // c.lw a2, 68(a3): uimm[5:3]=000 [2]=1 [6]=1
    check_rvc("c.lw", 16'b010_000_101_11_100_00, base_uop(CLS_LOAD, 10'd2, x(12), x(13), NONE,
                                                         NONE, 32'd68));
    // c.ld s0, 248(s1): uimm[5:3]=111 [7:6]=11
    check_rvc("c.ld", 16'b011_111_001_11_000_00, base_uop(CLS_LOAD, 10'd3, x(8), x(9), NONE, NONE,
                                                         32'd248));
    check_illegal("c q0 f3=4", 32'h0000_8000, 1'b1);
    check_rvc("c.fsd", 16'b101_010_011_10_001_00, base_uop(CLS_STORE, 10'h00b, NONE, x(11), f(9),
                                                          NONE, 32'd144));
    check_rvc("c.sw", 16'b110_001_011_01_001_00, base_uop(CLS_STORE, 10'd2, NONE, x(11), x(9),
                                                         NONE, 32'd72));
    check_rvc("c.sd", 16'b111_001_011_00_000_00, base_uop(CLS_STORE, 10'd3, NONE, x(11), x(8),
                                                         NONE, 32'd8));

    // Quadrant 1
    check_rvc("c.nop", 16'h0001, base_uop(CLS_ALU, OP_ADD, NONE, NONE, NONE, NONE, 0));
    check_rvc("c.addi -1", 16'b000_1_00101_11111_01, base_uop(CLS_ALU, OP_ADD, x(5), x(5), NONE,
                                                             NONE, 32'hffffffff));
    check_rvc("c.addiw", 16'b001_0_00101_00011_01, base_uop(CLS_ALU, OP_ADDW, x(5), x(5), NONE,
                                                           NONE, 32'd3));
    check_illegal("c.addiw x0", 32'h0000_2005, 1'b1);
    check_rvc("c.li", 16'b010_1_01010_10000_01, base_uop(CLS_ALU, OP_ADD, x(10), NONE, NONE, NONE,
                                                        -32'sd16));
    // c.addi16sp -512: nzimm[9]=1, others 0
    check_rvc("c.addi16sp", 16'b011_1_00010_00000_01, base_uop(CLS_ALU, OP_ADD, x(2), x(2), NONE,
                                                              NONE, -32'sd512));
    check_illegal("c.addi16sp 0", 32'h0000_6101, 1'b1);
    check_rvc("c.lui", 16'b011_1_00111_11111_01, base_uop(CLS_ALU, OP_LUI, x(7), NONE, NONE, NONE,
                                                         32'hfffff000));
    check_illegal("c.lui 0", 32'h0000_6381, 1'b1);
    check_rvc("c.srli 33", 16'b100_1_00_010_00001_01, base_uop(CLS_ALU, OP_SRL, x(10), x(10),
                                                              NONE, NONE, 32'd33));
    check_rvc("c.srai", 16'b100_0_01_010_00101_01, base_uop(CLS_ALU, OP_SRA, x(10), x(10), NONE,
                                                           NONE, 32'd5));
    check_rvc("c.andi", 16'b100_1_10_010_11110_01, base_uop(CLS_ALU, OP_AND, x(10), x(10), NONE,
                                                           NONE, -32'sd2));
    check_rvc("c.sub", 16'b100_0_11_010_00_011_01, base_uop(CLS_ALU, OP_SUB, x(10), x(10), x(11),
                                                           NONE, 0));
    check_rvc("c.xor", 16'b100_0_11_010_01_011_01, base_uop(CLS_ALU, OP_XOR, x(10), x(10), x(11),
                                                           NONE, 0));
    check_rvc("c.or", 16'b100_0_11_010_10_011_01, base_uop(CLS_ALU, OP_OR, x(10), x(10), x(11),
                                                          NONE, 0));
    check_rvc("c.and", 16'b100_0_11_010_11_011_01, base_uop(CLS_ALU, OP_AND, x(10), x(10), x(11),
                                                           NONE, 0));
    check_rvc("c.subw", 16'b100_1_11_010_00_011_01, base_uop(CLS_ALU, OP_SUBW, x(10), x(10),
                                                            x(11), NONE, 0));
    check_rvc("c.addw", 16'b100_1_11_010_01_011_01, base_uop(CLS_ALU, OP_ADDW, x(10), x(10),
                                                            x(11), NONE, 0));
    check_illegal("c q1 reserved", {16'b0, 16'b100_1_11_010_10_011_01}, 1'b1);
    check_illegal("c q1 reserved 2", {16'b0, 16'b100_1_11_010_11_011_01}, 1'b1);
    // c.j -2: offset bits all ones except bit 0
    u    = base_uop(CLS_JUMP, OP_JAL, NONE, NONE, NONE, NONE, -32'sd2);
    u.cf = CF_JUMP;
    check_rvc("c.j -2", 16'b101_11111111111_01, u);
    u    = base_uop(CLS_BRANCH, 10'd0, NONE, x(8), NONE, NONE, -32'sd256);
    u.cf = CF_BRANCH;
    check_rvc("c.beqz", 16'b110_1_00_000_00_000_01, u);
    u    = base_uop(CLS_BRANCH, 10'd1, NONE, x(9), NONE, NONE, 32'd34);
    u.cf = CF_BRANCH;
    check_rvc("c.bnez", 16'b111_0_00_001_00_011_01, u);

    // Quadrant 2
    check_rvc("c.slli", 16'b000_1_00011_00000_10, base_uop(CLS_ALU, OP_SLL, x(3), x(3), NONE,
                                                          NONE, 32'd32));
    check_rvc("c.slli x0", 16'b000_0_00000_00001_10, base_uop(CLS_ALU, OP_SLL, NONE, NONE, NONE,
                                                             NONE, 32'd1));
    // c.fldsp f3, 8(sp): uimm[4:3]=01
    check_rvc("c.fldsp", 16'b001_0_00011_01000_10, base_uop(CLS_LOAD, 10'h00b, f(3), x(2), NONE,
                                                           NONE, 32'd8));
    // c.lwsp a0, 252(sp): uimm[5]=1 [4:2]=111 [7:6]=11
    check_rvc("c.lwsp", 16'b010_1_01010_11111_10, base_uop(CLS_LOAD, 10'd2, x(10), x(2), NONE,
                                                          NONE, 32'd252));
    check_illegal("c.lwsp x0", {16'b0, 16'b010_1_00000_11111_10}, 1'b1);
    check_rvc("c.ldsp", 16'b011_0_01010_00100_10, base_uop(CLS_LOAD, 10'd3, x(10), x(2), NONE,
                                                          NONE, 32'd256));
    check_illegal("c.ldsp x0", {16'b0, 16'b011_0_00000_00100_10}, 1'b1);
    u    = base_uop(CLS_JUMP, OP_JALR, NONE, x(1), NONE, NONE, 0);
    u.cf = CF_RET;
    check_rvc("c.jr ra", 16'b100_0_00001_00000_10, u);
    u    = base_uop(CLS_JUMP, OP_JALR, NONE, x(6), NONE, NONE, 0);
    u.cf = CF_IND;
    check_rvc("c.jr t1", 16'b100_0_00110_00000_10, u);
    check_illegal("c.jr x0", {16'b0, 16'b100_0_00000_00000_10}, 1'b1);
    check_rvc("c.mv", 16'b100_0_01010_01011_10, base_uop(CLS_ALU, OP_ADD, x(10), NONE, x(11),
                                                        NONE, 0));
    check_rvc("c.ebreak", 16'b100_1_00000_00000_10, base_uop(CLS_SYSTEM, OP_EBREAK, NONE, NONE,
                                                            NONE, NONE, 0), 1'b1);
    u    = base_uop(CLS_JUMP, OP_JALR, x(1), x(5), NONE, NONE, 0);
    u.cf = CF_IND_CALL;
    check_rvc("c.jalr t0", 16'b100_1_00101_00000_10, u);
    check_rvc("c.add", 16'b100_1_01010_01011_10, base_uop(CLS_ALU, OP_ADD, x(10), x(10), x(11),
                                                         NONE, 0));
    // c.fsdsp f9, 512-8(sp): uimm[5:3]=111 [8:6]=111
    check_rvc("c.fsdsp", 16'b101_111_111_01001_10, base_uop(CLS_STORE, 10'h00b, NONE, x(2), f(9),
                                                           NONE, 32'd504));
    check_rvc("c.swsp", 16'b110_0001_00_01001_10, base_uop(CLS_STORE, 10'd2, NONE, x(2), x(9),
                                                          NONE, 32'd4));
    check_rvc("c.sdsp", 16'b111_001_000_00000_10, base_uop(CLS_STORE, 10'd3, NONE, x(2), NONE,
                                                          NONE, 32'd8));
  endtask

  // --------------------------------------------------------------------------
  // Lengths and fetch faults
  // --------------------------------------------------------------------------

  task automatic test_faults();
    inst_slot_t group [DecodeWidth];
    dec_uop_t   result [DecodeWidth];
    logic [DecodeWidth-1:0] result_valid;
    uop_t       u;

    check_illegal("48-bit", 32'hdead_b01f, 1'b0);
    check_illegal("64-bit", 32'h1234_503f, 1'b0);
    check_illegal("custom-0", r_type(0, 1, 2, 0, 3, 7'h0b), 1'b0);
    check_illegal("all ones", 32'hffff_ffff, 1'b0);

    // One fault slot a group, as the aligner steers them
    for (int i = 0; i < DecodeWidth; i++) group[i] = '0;
    group[0]       = make_slot(32'h0000_0013, 1'b0, 0);
    group[0].fault = FF_PAGE_FAULT;
    send_group(group, 1, result, result_valid);
    checks++;
    u          = base_uop(CLS_FAULT, OP_FAULT_FETCH_PAGE, NONE, NONE, NONE, NONE, 0);
    u.tval_sel = TVAL_PC;
    u.len32    = 1'b1;
    if (result_valid !== 6'b000001 || result[0].uop !== u || result[0].rom ||
        result[0].vec_crack || result[0].vset) begin
      errors++;
      $error("fetch page fault: %p", result[0]);
    end

    group[0]       = make_slot(32'h0000_0001, 1'b1, 2);
    group[0].fault = FF_ACCESS_FAULT;
    send_group(group, 1, result, result_valid);
    checks++;
    u          = base_uop(CLS_FAULT, OP_FAULT_FETCH_ACCESS, NONE, NONE, NONE, NONE, 0);
    u.tval_sel = TVAL_PC;
    u.offset   = offset_t'(2);
    if (result_valid !== 6'b000001 || result[0].uop !== u) begin
      errors++;
      $error("fetch access fault: %p", result[0]);
    end

    group[0]       = make_slot(32'hffff_ffff, 1'b0, 15);
    group[0].fault = FF_PAGE_FAULT;
    group[0].fault_next_page = 1'b1;
    send_group(group, 1, result, result_valid);
    checks++;
    u          = base_uop(CLS_FAULT, OP_FAULT_FETCH_PAGE, NONE, NONE, NONE, NONE, 0);
    u.tval_sel = TVAL_NEXT_PAGE;
    u.offset   = offset_t'(15);
    u.len32    = 1'b1;
    if (result_valid !== 6'b000001 || result[0].uop !== u) begin
      errors++;
      $error("fetch next-page fault: %p", result[0]);
    end
  endtask

  // --------------------------------------------------------------------------
  // Stop after a fault uop
  // --------------------------------------------------------------------------

  // Presents a group and checks for cycles that none of it is taken and
  // nothing leaves decode
  task automatic expect_stopped(input string name, input int cycles);
    for (int i = 0; i < DecodeWidth; i++) begin
      slot[i]       = make_slot(32'h0000_0013, 1'b0, 2 * i);
      slot[i].ftq   = '{wrap: 1'b0, idx: 6'd6};
      slot_valid[i] = (i < 2);
    end
    @(negedge clk);
    repeat (cycles) begin
      checks++;
      if (slot_ready || (dec_valid !== '0)) begin
        errors++;
        $error("%s: ready %b, valid %b while stopped", name, slot_ready, dec_valid);
      end
      @(negedge clk);
    end
    idle_inputs();
  endtask

  // No slot is delivered behind a fault uop until the back end redirects:
  // the younger slots of its group are dropped and later groups wait, also
  // across the fetch flush of a decode redirect. A partial flush that
  // removes the faulting entry ends the wait as well.
  task automatic test_fault_stop();
    inst_slot_t group [DecodeWidth];
    dec_uop_t   result [DecodeWidth];
    logic [DecodeWidth-1:0] result_valid;

    // Illegal encoding
    for (int i = 0; i < DecodeWidth; i++) group[i] = make_slot(32'h0000_0013, 1'b0, 2 * i);
    group[1] = make_slot(32'hffff_ffff, 1'b0, 2);
    send_group(group, 4, result, result_valid);
    checks++;
    if ((result_valid !== 6'b000011) || (result[1].uop.cls != CLS_FAULT)) begin
      errors++;
      $error("illegal encoding: valid %b, slot 1 %p", result_valid, result[1].uop);
    end
    expect_stopped("illegal encoding", 20);
    flush_fetch();
    expect_stopped("illegal encoding, after a fetch flush", 5);
    trap_flush();
    send_group(group, 1, result, result_valid);
    checks++;
    if (result_valid !== 6'b000001) begin
      errors++;
      $error("illegal encoding: valid %b after the redirect", result_valid);
    end

    // Privilege check: csrr of an M-mode CSR at U
    context_value.priv = PRIV_U;
    trap_flush();
    group[0] = make_slot(i_type(12'h300, 0, 3'b010, 5, 7'h73), 1'b0, 0);
    group[1] = make_slot(32'h0000_0013, 1'b0, 2);
    send_group(group, 2, result, result_valid);
    checks++;
    if ((result_valid !== 6'b000001) || (result[0].uop.op != OP_FAULT_ILLEGAL)) begin
      errors++;
      $error("privilege fault: valid %b, slot 0 %p", result_valid, result[0].uop);
    end
    expect_stopped("privilege fault", 20);
    context_value.priv = PRIV_M;
    trap_flush();

    // A partial flush of the faulting entry
    group[0] = make_slot(32'hffff_ffff, 1'b0, 0);
    send_group(group, 1, result, result_valid);
    expect_stopped("before a partial flush", 5);
    fetch_flush.valid = 1'b1;
    fetch_flush.all   = 1'b0;
    fetch_flush.from  = '{wrap: 1'b0, idx: 6'd5};
    @(negedge clk);
    fetch_flush = '0;
    @(negedge clk);
    checks++;
    if (!slot_ready) begin
      errors++;
      $error("partial flush of the faulting entry: still stopped");
    end
    fault_out = 1'b0;
  endtask

  // A fault captured in the cycle of a partial flush of a younger entry
  // stops decode, whatever the entry of the stop before it. The stop before
  // it lies at entry 40, past the flush from entry 39.
  task automatic test_fault_stop_flush();
    inst_slot_t group [DecodeWidth];
    dec_uop_t   result [DecodeWidth];
    logic [DecodeWidth-1:0] result_valid;

    for (int i = 0; i < DecodeWidth; i++) begin
      group[i]     = make_slot(32'h0000_0013, 1'b0, 2 * i);
      group[i].ftq = '{wrap: 1'b0, idx: 6'd40};
    end
    group[0] = make_slot(32'hffff_ffff, 1'b0, 0);
    group[0].ftq = '{wrap: 1'b0, idx: 6'd40};
    send_group(group, 1, result, result_valid);
    expect_stopped("fault at entry 40", 5);
    trap_flush();

    // Entry 30 holds a nop and the fault, entry 31 two more nops
    for (int i = 0; i < DecodeWidth; i++) begin
      group[i]     = make_slot(32'h0000_0013, 1'b0, 2 * i);
      group[i].ftq = '{wrap: 1'b0, idx: (i < 2) ? 6'd30 : 6'd31};
    end
    group[1] = make_slot(32'hffff_ffff, 1'b0, 2);
    group[1].ftq = '{wrap: 1'b0, idx: 6'd30};
    @(negedge clk);
    for (int i = 0; i < DecodeWidth; i++) begin
      slot[i]       = group[i];
      slot_valid[i] = (i < 4);
    end
    fetch_flush.valid = 1'b1;
    fetch_flush.all   = 1'b0;
    fetch_flush.from  = '{wrap: 1'b0, idx: 6'd39};
    checks++;
    if (!slot_ready) begin
      errors++;
      $error("fault beside a partial flush: not ready after the redirect");
    end
    @(negedge clk);
    fetch_flush = '0;
    idle_inputs();
    checks++;
    if ((dec_valid !== 6'b000011) || (dec[1].uop.cls != CLS_FAULT)) begin
      errors++;
      $error("fault beside a partial flush: valid %b, slot 1 %p", dec_valid, dec[1].uop);
    end
    @(negedge clk);
    expect_stopped("fault beside a partial flush", 20);
    trap_flush();
  endtask

  // --------------------------------------------------------------------------
  // Early redirect
  // --------------------------------------------------------------------------

  logic                   seen_redirect;
  dec_redirect_t          seen_redirect_value;
  logic [DecodeWidth-1:0] seen_cf_valid;
  dec_cf_t                seen_cf [DecodeWidth];
  int unsigned            redirect_count;

  always @(posedge clk) begin
    if (redirect_valid) begin
      seen_redirect       <= 1'b1;
      seen_redirect_value <= redirect;
      redirect_count      <= redirect_count + 1;
    end
    if (cf_valid != '0) begin
      seen_cf_valid <= cf_valid;
      seen_cf       <= cf;
    end
  end

  task automatic clear_seen();
    @(negedge clk);
    seen_redirect  = 1'b0;
    seen_cf_valid  = '0;
    redirect_count = 0;
  endtask

  task automatic expect_redirect(input string name, input dec_redirect_t want,
                                 input logic [DecodeWidth-1:0] want_valid,
                                 input logic [DecodeWidth-1:0] got_valid,
                                 input dec_uop_t got [DecodeWidth], input int cut);
    repeat (2) @(negedge clk);
    checks++;
    if (!seen_redirect || seen_redirect_value !== want || got_valid !== want_valid ||
        redirect_count != 1) begin
      errors++;
      $error("%s: redirect %0d %p valid %b, expected %p valid %b", name, seen_redirect,
             seen_redirect_value, got_valid, want, want_valid);
    end
    if (cut >= 0 && !got[cut].entry_end) begin
      errors++;
      $error("%s: redirecting slot %0d lacks entry_end", name, cut);
    end
  endtask

  task automatic expect_no_redirect(input string name, input logic [DecodeWidth-1:0] want_valid,
                                    input logic [DecodeWidth-1:0] got_valid);
    repeat (2) @(negedge clk);
    checks++;
    if (seen_redirect || got_valid !== want_valid) begin
      errors++;
      $error("%s: unexpected redirect %p or valid %b", name, seen_redirect_value, got_valid);
    end
  endtask

  task automatic test_redirect();
    inst_slot_t    group [DecodeWidth];
    dec_uop_t      result [DecodeWidth];
    logic [DecodeWidth-1:0] result_valid;
    dec_redirect_t want;
    logic [47:0]   pc;

    // Missed jal in slot 2 cuts the entry and drops slots 3 to 5
    clear_seen();
    for (int i = 0; i < DecodeWidth; i++) group[i] = make_slot(32'h0000_0013, 1'b0, 2 * i);
    group[2] = make_slot(j_type(-64, 1), 1'b0, 4);
    send_group(group, 6, result, result_valid);
    pc                = BasePc + 48'd8;
    want              = '0;
    want.kind         = DRD_MISSED_JUMP;
    want.ftq          = group[2].ftq;
    want.offset       = offset_t'(4);
    want.end_parcel   = parcel_t'(5);
    want.taken        = 1'b1;
    want.cf           = CF_CALL;
    want.target       = pc - 48'd64;
    want.return_addr  = pc + 48'd4;
    expect_redirect("missed jal", want, 6'b000111, result_valid, result, 2);
    checks++;
    if (seen_cf_valid !== 6'b000100 || seen_cf[2].cf !== CF_CALL ||
        seen_cf[2].end_parcel !== parcel_t'(5)) begin
      errors++;
      $error("missed jal: cf report %b %p", seen_cf_valid, seen_cf[2]);
    end

    // Squash: the next group is dropped until the FTQ flush
    send_group(group, 6, result, result_valid);
    checks++;
    if (result_valid !== '0) begin
      errors++;
      $error("squash: group after redirect was kept (%b)", result_valid);
    end
    flush_fetch();

    // Predicted c.j with the right target: no redirect
    clear_seen();
    for (int i = 0; i < DecodeWidth; i++) group[i] = '0;
    group[0]             = make_slot({16'b0, 16'b101_00000001000_01}, 1'b1, 15);
    group[0].entry_end   = 1'b1;
    group[0].pred_taken  = 1'b1;
    group[0].pred_target = BasePc + 48'd30 + 48'd8;
    group[1]             = make_slot(32'h0000_0013, 1'b0, 0);
    send_group(group, 2, result, result_valid);
    expect_no_redirect("predicted c.j", 6'b000011, result_valid);

    // Predicted c.j with a wrong target
    clear_seen();
    group[0].pred_target = BasePc + 48'd30 + 48'd18;
    send_group(group, 2, result, result_valid);
    want             = '0;
    want.kind        = DRD_WRONG_TARGET;
    want.ftq         = group[0].ftq;
    want.offset      = offset_t'(15);
    want.end_parcel  = parcel_t'(15);
    want.taken       = 1'b1;
    want.cf          = CF_JUMP;
    want.target      = BasePc + 48'd30 + 48'd8;
    want.return_addr = BasePc + 48'd32;
    expect_redirect("wrong c.j target", want, 6'b000001, result_valid, result, 0);
    flush_fetch();

    // Branch predicted taken, wrong and right targets; carried offset -1
    clear_seen();
    group[0]             = make_slot(b_type(-2, 2, 1, 1), 1'b0, -1);
    group[0].entry_end   = 1'b1;
    group[0].pred_taken  = 1'b1;
    group[0].pred_target = BasePc - 48'd4;
    send_group(group, 2, result, result_valid);
    expect_no_redirect("predicted bne", 6'b000011, result_valid);

    clear_seen();
    group[0].pred_target = BasePc;
    send_group(group, 2, result, result_valid);
    want             = '0;
    want.kind        = DRD_WRONG_TARGET;
    want.ftq         = group[0].ftq;
    want.offset      = offset_t'(-1);
    want.end_parcel  = parcel_t'(0);
    want.taken       = 1'b1;
    want.cf          = CF_BRANCH;
    want.target      = BasePc - 48'd4;
    want.return_addr = BasePc + 48'd2;
    expect_redirect("wrong bne target", want, 6'b000001, result_valid, result, 0);
    flush_fetch();

    // False hit on an addi in slot 1
    clear_seen();
    for (int i = 0; i < DecodeWidth; i++) group[i] = make_slot(32'h0000_0013, 1'b0, 2 * i);
    group[1]             = make_slot(32'h0000_0001, 1'b1, 2);
    group[1].entry_end   = 1'b1;
    group[1].pred_taken  = 1'b1;
    group[1].pred_target = 48'h1234;
    send_group(group, 4, result, result_valid);
    want             = '0;
    want.kind        = DRD_FALSE_HIT;
    want.ftq         = group[1].ftq;
    want.offset      = offset_t'(2);
    want.end_parcel  = parcel_t'(2);
    want.taken       = 1'b0;
    want.cf          = CF_NONE;
    want.target      = BasePc + 48'd6;
    want.return_addr = BasePc + 48'd6;
    expect_redirect("false hit", want, 6'b000011, result_valid, result, 1);
    flush_fetch();

    // Predicted jalr and not-predicted branch: no redirect
    clear_seen();
    for (int i = 0; i < DecodeWidth; i++) group[i] = make_slot(32'h0000_0013, 1'b0, 2 * i);
    group[0]             = make_slot(b_type(64, 2, 1, 0), 1'b0, 0);
    group[1]             = make_slot(i_type(0, 1, 0, 0, JALR), 1'b0, 2);
    group[1].entry_end   = 1'b1;
    group[1].pred_taken  = 1'b1;
    group[1].pred_target = 48'h5678;
    send_group(group, 6, result, result_valid);
    expect_no_redirect("ret and branch", 6'b111111, result_valid);
    checks++;
    if (seen_cf_valid !== 6'b000011 || seen_cf[1].cf !== CF_RET ||
        seen_cf[0].cf !== CF_BRANCH) begin
      errors++;
      $error("cf report: %b %p %p", seen_cf_valid, seen_cf[0], seen_cf[1]);
    end

    // Predicted end on the first half of a 32-bit addi: cut after it
    clear_seen();
    for (int i = 0; i < DecodeWidth; i++) group[i] = make_slot(32'h0000_0013, 1'b0, 2 * i);
    group[2].entry_end   = 1'b1;
    group[2].pred_taken  = 1'b1;
    group[2].pred_target = 48'h9990;
    group[2].end_split   = 1'b1;
    send_group(group, 6, result, result_valid);
    want             = '0;
    want.kind        = DRD_FALSE_HIT;
    want.ftq         = group[2].ftq;
    want.offset      = offset_t'(4);
    want.end_parcel  = parcel_t'(5);
    want.taken       = 1'b0;
    want.cf          = CF_NONE;
    want.target      = BasePc + 48'd12;
    want.return_addr = BasePc + 48'd12;
    expect_redirect("split addi", want, 6'b000111, result_valid, result, 2);
    flush_fetch();

    // The same on a branch whose target matches: still a false hit
    clear_seen();
    group[2]             = make_slot(b_type(-8, 2, 1, 0), 1'b0, 4);
    group[2].entry_end   = 1'b1;
    group[2].pred_taken  = 1'b1;
    group[2].pred_target = BasePc;
    group[2].end_split   = 1'b1;
    send_group(group, 6, result, result_valid);
    expect_redirect("split branch", want, 6'b000111, result_valid, result, 2);
    flush_fetch();

    // The same on a jal: the jump was not predicted
    clear_seen();
    group[2]             = make_slot(j_type(32, 0), 1'b0, 4);
    group[2].entry_end   = 1'b1;
    group[2].pred_taken  = 1'b1;
    group[2].pred_target = BasePc + 48'd40;
    group[2].end_split   = 1'b1;
    send_group(group, 6, result, result_valid);
    want.kind   = DRD_MISSED_JUMP;
    want.taken  = 1'b1;
    want.cf     = CF_JUMP;
    want.target = BasePc + 48'd40;
    expect_redirect("split jal", want, 6'b000111, result_valid, result, 2);
    flush_fetch();

    // First half alone at parcel 15: dropped, entry cut at parcel 14 and
    // refetched from the half's address with the record there marked stale.
    // Its garbage decodes as a jal.
    clear_seen();
    for (int i = 0; i < DecodeWidth; i++) group[i] = '0;
    group[0]             = make_slot(32'h0000_0001, 1'b1, 14);
    group[1]             = make_slot({16'b0, 16'h006f}, 1'b0, 15);
    group[1].entry_end   = 1'b1;
    group[1].pred_taken  = 1'b1;
    group[1].pred_target = 48'h4444;
    group[1].end_split   = 1'b1;
    group[2]             = make_slot(32'h0000_0013, 1'b0, 0);
    group[2].ftq         = '{wrap: 1'b0, idx: 6'd6};
    send_group(group, 3, result, result_valid);
    want             = '0;
    want.kind        = DRD_FALSE_HIT;
    want.ftq         = group[1].ftq;
    want.offset      = offset_t'(15);
    want.end_parcel  = parcel_t'(14);
    want.taken       = 1'b0;
    want.cf          = CF_NONE;
    want.target      = BasePc + 48'd30;
    want.return_addr = BasePc + 48'd34;
    want.stale_start = 1'b1;
    expect_redirect("open half", want, 6'b000001, result_valid, result, 0);
    checks++;
    if (seen_cf_valid !== '0) begin
      errors++;
      $error("open half: control transfer reported for a dropped half (%b)", seen_cf_valid);
    end
    flush_fetch();

    // Two unpredicted jumps: the older one redirects
    clear_seen();
    for (int i = 0; i < DecodeWidth; i++) group[i] = make_slot(32'h0000_0013, 1'b0, 2 * i);
    group[1] = make_slot(j_type(100, 0), 1'b0, 2);
    group[3] = make_slot(j_type(200, 1), 1'b0, 6);
    send_group(group, 6, result, result_valid);
    want             = '0;
    want.kind        = DRD_MISSED_JUMP;
    want.ftq         = group[1].ftq;
    want.offset      = offset_t'(2);
    want.end_parcel  = parcel_t'(3);
    want.taken       = 1'b1;
    want.cf          = CF_JUMP;
    want.target      = BasePc + 48'd104;
    want.return_addr = BasePc + 48'd8;
    expect_redirect("two jumps", want, 6'b000011, result_valid, result, 1);
    flush_fetch();

    // Illegal slot predicted taken: the fault uop is kept and ends its
    // entry as a false hit
    clear_seen();
    group[0]            = make_slot(32'hffff_ffff, 1'b0, 0);
    group[0].entry_end  = 1'b1;
    group[0].pred_taken = 1'b1;
    group[1]            = make_slot(32'h0000_0013, 1'b0, 2);
    send_group(group, 2, result, result_valid);
    want             = '0;
    want.kind        = DRD_FALSE_HIT;
    want.ftq         = group[0].ftq;
    want.offset      = offset_t'(0);
    want.end_parcel  = parcel_t'(1);
    want.taken       = 1'b0;
    want.cf          = CF_NONE;
    want.target      = BasePc + 48'd4;
    want.return_addr = BasePc + 48'd4;
    expect_redirect("illegal predicted", want, 6'b000001, result_valid, result, 0);
    flush_fetch();

    // A fetch-fault slot never redirects, even at a predicted end
    clear_seen();
    group[0]            = make_slot(32'h0000_0013, 1'b0, 0);
    group[0].entry_end  = 1'b1;
    group[0].pred_taken = 1'b1;
    group[0].fault      = FF_PAGE_FAULT;
    send_group(group, 1, result, result_valid);
    expect_no_redirect("fetch fault predicted", 6'b000001, result_valid);

    // An illegal jalr (funct3 not 0) and an illegal c.jr at a predicted end
    // are false hits, a legal jalr there is not
    clear_seen();
    group[0]            = make_slot(i_type(0, 1, 1, 0, 7'h67), 1'b0, 0);
    group[0].entry_end  = 1'b1;
    group[0].pred_taken = 1'b1;
    send_group(group, 1, result, result_valid);
    want.target      = BasePc + 48'd4;
    want.return_addr = BasePc + 48'd4;
    expect_redirect("illegal jalr predicted", want, 6'b000001, result_valid, result, 0);
    flush_fetch();
    clear_seen();
    group[0]            = make_slot(32'h0000_8002, 1'b1, 0);
    group[0].entry_end  = 1'b1;
    group[0].pred_taken = 1'b1;
    send_group(group, 1, result, result_valid);
    want.end_parcel  = parcel_t'(0);
    want.target      = BasePc + 48'd2;
    want.return_addr = BasePc + 48'd2;
    expect_redirect("c.jr x0 predicted", want, 6'b000001, result_valid, result, 0);
    flush_fetch();
    clear_seen();
    group[0]            = make_slot(i_type(0, 1, 0, 0, 7'h67), 1'b0, 0);
    group[0].entry_end  = 1'b1;
    group[0].pred_taken = 1'b1;
    send_group(group, 1, result, result_valid);
    expect_no_redirect("jalr predicted", 6'b000001, result_valid);
  endtask

  // --------------------------------------------------------------------------
  // Handshake and flushes
  // --------------------------------------------------------------------------

  task automatic test_handshake();
    inst_slot_t group [DecodeWidth];

    for (int i = 0; i < DecodeWidth; i++) group[i] = make_slot(32'h0000_0013, 1'b0, 2 * i);
    @(negedge clk);
    dec_ready = 1'b0;
    for (int i = 0; i < DecodeWidth; i++) begin
      slot[i]       = group[i];
      slot_valid[i] = 1'b1;
    end
    // The first held group leaves the skid free, the second fills it
    @(negedge clk);
    checks++;
    if (dec_valid !== 6'b111111 || !slot_ready) begin
      errors++;
      $error("backpressure, skid free: valid %b ready %b", dec_valid, slot_ready);
    end
    @(negedge clk);
    checks++;
    if (dec_valid !== 6'b111111 || slot_ready) begin
      errors++;
      $error("backpressure, skid full: valid %b ready %b", dec_valid, slot_ready);
    end
    repeat (2) @(negedge clk);
    if (dec_valid !== 6'b111111) begin
      errors++;
      $error("backpressure: group not held");
    end

    // Partial flush drops slots of entry 5 and younger
    fetch_flush.valid    = 1'b1;
    fetch_flush.all      = 1'b0;
    fetch_flush.from     = '{wrap: 1'b0, idx: 6'd5};
    @(negedge clk);
    fetch_flush = '0;
    checks++;
    if (dec_valid !== '0) begin
      errors++;
      $error("partial flush: valid %b", dec_valid);
    end
    @(negedge clk);
    if (dec_valid !== 6'b111111) begin
      errors++;
      $error("refill after partial flush: valid %b", dec_valid);
    end
    flush_all = 1'b1;
    @(negedge clk);
    flush_all = 1'b0;
    idle_inputs();
    checks++;
    if (dec_valid !== '0) begin
      errors++;
      $error("flush_all: valid %b", dec_valid);
    end
    dec_ready = 1'b1;
    @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Random encodings
  // --------------------------------------------------------------------------

  // Rules of the specification that hold for every encoding: operand
  // encoding, fault contents and the flags of each class
  task automatic test_random(int unsigned count);
    inst_slot_t group [DecodeWidth];
    dec_uop_t   result [DecodeWidth];
    logic [DecodeWidth-1:0] result_valid;
    logic [DecodeWidth-1:0] want_valid;
    for (int n = 0; n < count; n++) begin
      for (int i = 0; i < DecodeWidth; i++) begin
        logic [31:0] bits;
        bit          rvc;
        bits     = $urandom;
        rvc      = (bits[1:0] != 2'b11);
        group[i] = make_slot(bits, rvc, 2 * i);
        if (bits[6:0] == JAL || (rvc && bits[15:13] == 3'b101 && bits[1:0] == 2'b01)) begin
          group[i] = make_slot(32'h0000_0013, 1'b0, 2 * i);
        end
      end
      send_group(group, 6, result, result_valid);

      // Every slot up to the first fault uop, and none behind it
      want_valid = 6'b111111;
      for (int i = DecodeWidth - 1; i >= 0; i--) begin
        if (result[i].uop.cls == CLS_FAULT) want_valid = DecodeWidth'((2 << i) - 1);
      end
      checks++;
      if (result_valid !== want_valid) begin
        errors++;
        $error("random group %0d: valid %b, expected %b", n, result_valid, want_valid);
      end
      for (int i = 0; i < DecodeWidth; i++) begin
        uop_t u;
        if (!result_valid[i]) continue;
        u = result[i].uop;
        if ($isunknown(result[i])) begin
          errors++;
          $error("random %h: unknown bits in %p", group[i].inst, result[i]);
        end
        foreach (u.src[k]) begin
          if (u.src[k].idx[5] || (u.src[k].rclass == RC_NONE && u.src[k].idx != 0) ||
              (u.src[k].rclass == RC_INT && u.src[k].idx == 0)) begin
            errors++;
            $error("random %h: bad source %0d %p", group[i].inst, k, u.src[k]);
          end
        end
        if (u.dst.idx[5] || (u.dst.rclass == RC_NONE && u.dst.idx != 0) ||
            (u.dst.rclass == RC_INT && u.dst.idx == 0)) begin
          errors++;
          $error("random %h: bad destination %p", group[i].inst, u.dst);
        end
        if (u.cls == CLS_FAULT && (u.op != OP_FAULT_ILLEGAL || u.tval_sel != TVAL_ENCODING ||
                                   u.imm != group[i].inst)) begin
          errors++;
          $error("random %h: bad fault uop %p", group[i].inst, u);
        end
        if (result[i].rom && u.cls != CLS_SYSTEM || result[i].vset && u.cls != CLS_VSET ||
            result[i].vec_crack && !(u.cls inside {CLS_VALU, CLS_VMEM}) ||
            u.mf_store != (u.cls == CLS_STORE) || u.len32 != !group[i].rvc || !u.last ||
            u.crack_cnt != 5'd1 || u.offset != group[i].offset) begin
          errors++;
          $error("random %h: inconsistent flags %p", group[i].inst, result[i]);
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    idle_inputs();
    dec_ready     = 1'b1;
    flush_all     = 1'b0;
    fetch_flush   = '0;
    context_value = '0;
    context_value.priv = PRIV_M;
    cfg           = '0;
    seen_redirect = 1'b0;
    seen_cf_valid = '0;
    redirect_count = 0;
    fault_out     = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_integer();
    test_control();
    test_memory();
    test_system();
    test_privilege();
    test_float();
    test_vector();
    test_compressed();
    test_faults();
    test_fault_stop();
    test_fault_stop_flush();
    test_redirect();
    test_handshake();
    test_random(3000);

    $display("decode checks: %0d, errors: %0d", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
