// ============================================================================
// tb_decode_ref.sv
// Decoder stage against the reference model
// ============================================================================

module tb_decode_ref;

  timeunit 1ns;
  timeprecision 1ps;

  import flu_pkg::*;
  import flu_ref_model_pkg::*;

  localparam int unsigned RandomGroups = 4000;
  localparam int unsigned Watchdog     = 200000;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  logic                   clk;
  logic                   rst_n;

  logic [DecodeWidth-1:0] slot_valid;
  inst_slot_t             slot [DecodeWidth];
  logic                   slot_ready;

  logic [DecodeWidth-1:0] dec_valid;
  dec_uop_t               dec [DecodeWidth];
  logic                   dec_ready;

  logic                   dec_redirect_valid;
  dec_redirect_t          dec_redirect;
  logic [DecodeWidth-1:0] dec_cf_valid;
  dec_cf_t                dec_cf [DecodeWidth];

  logic                   flush_all;
  fetch_flush_t           fetch_flush;
  context_t               context_value;
  cfg_t                   cfg;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------

  flu_decode dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .slot_valid_i         (slot_valid),
    .slot_i               (slot),
    .slot_ready_o         (slot_ready),
    .dec_valid_o          (dec_valid),
    .dec_o                (dec),
    .dec_ready_i          (dec_ready),
    .dec_redirect_valid_o (dec_redirect_valid),
    .dec_redirect_o       (dec_redirect),
    .dec_cf_valid_o       (dec_cf_valid),
    .dec_cf_o             (dec_cf),
    .flush_all_i          (flush_all),
    .fetch_flush_i        (fetch_flush),
    .context_i            (context_value),
    .cfg_i                (cfg)
  );

  // --------------------------------------------------------------------------
  // Stimulus and expected uops
  // --------------------------------------------------------------------------

  class decode_item;
    inst_slot_t slot_value;
    priv_e      priv;
    uop_t       expected;
    bit         rom;
    bit         vec_crack;
    bit         vset;
  endclass

  decode_item      groups[$][$];
  decode_item      expected_queue[$];
  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     checked;
  int unsigned     faults_checked;
  int unsigned     rvc_checked;
  int unsigned     long_checked;
  int unsigned     priv_faults;
  int unsigned     fault_stops;
  int              fault_at;
  priv_e           group_priv;
  int unsigned     ready_percent;
  logic [63:0]     next_pc;
  ftq_ptr_t        next_ftq;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  function automatic bit is_rom(uop_t u);
    return u.cls == CLS_SYSTEM && u.op != OP_FENCE;
  endfunction

  // Static privilege rules of system instructions, from the interface
  // specification's table. Rules that need machine state are the back end's.
  function automatic bit priv_allows(logic [31:0] encoding, priv_e priv);
    int          level;
    logic [11:0] csr;
    bit          write;
    level = (priv == PRIV_M) ? 3 : (priv == PRIV_S) ? 1 : 0;
    if (encoding[6:0] != 7'h73) return 1;
    csr   = encoding[31:20];
    write = (encoding[13:12] == 2'b01) || (encoding[19:15] != 5'd0);
    case (encoding[14:12])
      3'b000: begin
        if (encoding == 32'h3020_0073) return level == 3;
        if (encoding == 32'h1020_0073 || encoding == 32'h1050_0073) return level >= 1;
        if (encoding[31:25] == 7'b0001001) return level >= 1;
        return 1;
      end
      3'b100:  return 1;
      default: return (int'(csr[9:8]) <= level) && !(csr[11:10] == 2'b11 && write);
    endcase
  endfunction

  // One slot of a group at the running PC; 32-bit instructions may start
  // at the last parcel and then carry offset -1
  function automatic decode_item make_item(logic [31:0] encoding, fetch_fault_e fault, bit next_page);
    decode_item item;
    bit         len32;
    item                           = new();
    len32                          = encoding[1:0] == 2'b11;
    item.slot_value                = '0;
    item.slot_value.inst           = len32 ? encoding : {16'h0, encoding[15:0]};
    item.slot_value.rvc            = !len32;
    item.slot_value.ftq            = next_ftq;
    item.slot_value.pc             = vaddr_t'(next_pc);
    item.slot_value.offset         = flu_ref_model::offset_of(next_pc, len32);
    item.slot_value.fault          = fault;
    item.slot_value.fault_next_page = next_page;
    if (fault != FF_NONE) begin
      item.expected = flu_ref_model::fetch_fault_uop(next_pc, len32, fault == FF_PAGE_FAULT, next_page);
    end else begin
      item.expected = flu_ref_model::decode(encoding, next_pc);
      if (len32 && item.expected.cls == CLS_SYSTEM && !priv_allows(encoding, group_priv)) begin
        item.expected = flu_ref_model::fault_uop(encoding, next_pc, len32);
        priv_faults++;
      end
    end
    item.priv = group_priv;

    // A jal is predicted taken with its target so that decode keeps the group
    if (item.expected.cls == CLS_JUMP && item.expected.op == OP_JAL) begin
      item.slot_value.pred_taken  = 1'b1;
      item.slot_value.pred_target = vaddr_t'(next_pc + 64'(signed'(item.expected.imm)));
      item.slot_value.entry_end   = 1'b1;
    end
    item.rom       = is_rom(item.expected);
    item.vec_crack = item.expected.cls == CLS_VALU || item.expected.cls == CLS_VMEM;
    item.vset      = item.expected.cls == CLS_VSET;
    next_pc += len32 ? 4 : 2;
    if (item.slot_value.entry_end) begin
      next_pc  = item.slot_value.pred_target;
      next_ftq = ftq_inc(next_ftq, 1);
    end
    return item;
  endfunction

  // Encodings weighted towards legal major opcodes
  function automatic logic [31:0] random_encoding();
    logic [31:0] value;
    logic [6:0]  opcodes [18] = '{7'h13, 7'h1B, 7'h37, 7'h17, 7'h33, 7'h3B, 7'h63, 7'h6F, 7'h67,
                                  7'h03, 7'h23, 7'h07, 7'h27, 7'h2F, 7'h0F, 7'h73, 7'h53, 7'h57};
    value = $urandom;
    case ($urandom % 8)
      0, 1, 2: value[1:0] = value[1:0] == 2'b11 ? 2'b01 : value[1:0];
      3:       value[6:0] = {value[6:2], 2'b11};
      default: value[6:0] = opcodes[$urandom % 18];
    endcase
    if (value[6:0] == 7'h57 && ($urandom % 2)) value[14:12] = 3'b111;
    return value;
  endfunction

  function automatic void add_group(logic [31:0] encodings[$]);
    decode_item group[$];
    foreach (encodings[i]) group.push_back(make_item(encodings[i], FF_NONE, 0));
    groups.push_back(group);
  endfunction

  function automatic void build_stimulus();
    logic [31:0] list[$];
    next_pc  = 64'h8000_0000;
    next_ftq = '0;

    // Directed: illegal encodings of every length, hints, system, vector
    list = '{32'h0000, 32'h0004, 32'h8000, 32'h2001, 32'h4002, 32'h8002};
    add_group(list);
    list = '{32'h9c41, 32'h6001, 32'h0001, 32'h4081, 32'h6085, 32'h0082};
    add_group(list);
    list = '{32'h0000_000b, 32'h0000_702b, 32'h0000_7003, 32'h0000_4023, 32'h0400_0033, 32'h4000_1033};
    add_group(list);
    list = '{32'h0000_a063, 32'h0000_1067, 32'h0000_4073, 32'h0000_1007, 32'h0000_200f, 32'hffff_ffff};
    add_group(list);
    list = '{32'h0000_001f, 32'h0000_003f, 32'h0000_007f, 32'h3002_0073, 32'h1020_0073, 32'h1050_0073};
    add_group(list);
    list = '{32'h0000_0073, 32'h0010_0073, 32'h9002, 32'h0000_100f, 32'h12a3_8073, 32'h3002_a073};
    add_group(list);
    list = '{32'h0d25_72d7, 32'h0246_0457, 32'h8065_72d7, 32'hc085_72d7, 32'h0006_2407, 32'h0206_0427};
    add_group(list);
    list = '{32'h0000_a001, 32'h0000_8082, 32'h0000_9082, 32'h0000_0097, 32'h0000_80e7, 32'h0011_0113};
    add_group(list);

    // System instructions at each privilege: returns, wfi, sfence.vma,
    // CSRs of each level, and reads and writes of read-only CSRs
    for (int level = 0; level < 3; level++) begin
      group_priv = (level == 0) ? PRIV_M : (level == 1) ? PRIV_S : PRIV_U;
      list = '{32'h3020_0073, 32'h1020_0073, 32'h1050_0073, 32'h1200_0073, 32'h0000_0073, 32'h0010_0073};
      add_group(list);
      list = '{32'h3000_22f3, 32'h1000_22f3, 32'h6000_22f3, 32'h7b10_22f3, 32'hc000_22f3, 32'h0010_22f3};
      add_group(list);
      list = '{32'hc002_a073, 32'hc000_1073, 32'hc000_5073, 32'hc000_6073, 32'hc000_e073, 32'hc000_3073};
      add_group(list);
      list = '{32'hf140_22f3, 32'hf141_1073, 32'h1800_9073, 32'hd000_22f3, 32'h3400_d073, 32'h0005_6073};
      add_group(list);
    end
    group_priv = PRIV_M;

    // Fetch faults, one of them on the second page of a straddle
    begin
      decode_item group[$];
      group.push_back(make_item(32'h0000_0013, FF_PAGE_FAULT, 0));
      groups.push_back(group);
      group.delete();
      next_pc = 64'h8000_0ffe;
      group.push_back(make_item(32'h0000_0013, FF_PAGE_FAULT, 1));
      groups.push_back(group);
      group.delete();
      group.push_back(make_item(32'h0000_0001, FF_ACCESS_FAULT, 0));
      groups.push_back(group);
    end

    // Random groups of one to six
    for (int g = 0; g < int'(RandomGroups); g++) begin
      int unsigned size;
      list.delete();
      size = 1 + ($urandom % DecodeWidth);
      case ($urandom % 3)
        0:       group_priv = PRIV_M;
        1:       group_priv = PRIV_S;
        default: group_priv = PRIV_U;
      endcase
      for (int unsigned i = 0; i < size; i++) list.push_back(random_encoding());
      add_group(list);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Drive and check
  // --------------------------------------------------------------------------

  function automatic void check_output(dec_uop_t actual);
    decode_item item;
    string      difference;
    if (expected_queue.size() == 0) begin
      errors++;
      $error("decoder output with no expected uop: %s", flu_ref_model::describe(actual.uop));
      return;
    end
    item       = expected_queue.pop_front();
    difference = flu_ref_model::compare(item.expected, actual.uop);
    checked++;
    if (item.expected.cls == CLS_FAULT) faults_checked++;
    if (!item.expected.len32) rvc_checked++;
    if (difference != "" || actual.rom != item.rom || actual.vec_crack != item.vec_crack ||
        actual.vset != item.vset || actual.ftq != item.slot_value.ftq ||
        actual.entry_end != item.slot_value.entry_end) begin
      errors++;
      $error("pc %h encoding %h: %s rom %0d/%0d vec_crack %0d/%0d vset %0d/%0d ftq %h/%h entry_end %0d/%0d",
             item.slot_value.pc, item.slot_value.inst, difference, actual.rom, item.rom, actual.vec_crack,
             item.vec_crack, actual.vset, item.vset, actual.ftq, item.slot_value.ftq, actual.entry_end,
             item.slot_value.entry_end);
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst_n && dec_ready) begin
      for (int i = 0; i < int'(DecodeWidth); i++) begin
        if (dec_valid[i]) check_output(dec[i]);
      end
    end
    if (rst_n && dec_redirect_valid) begin
      errors++;
      $error("unexpected early redirect of kind %0d at offset %0d", dec_redirect.kind, dec_redirect.offset);
    end
    dec_ready <= ($urandom % 100) < ready_percent;
    if (cycle > Watchdog) $fatal(1, "watchdog: %0d uops checked, %0d expected left", checked,
                                 expected_queue.size());
  end

  initial begin : main
    cycle         = 0;
    errors        = 0;
    checked       = 0;
    faults_checked = 0;
    rvc_checked   = 0;
    long_checked  = 0;
    priv_faults   = 0;
    fault_stops   = 0;
    group_priv    = PRIV_M;
    ready_percent = 70;
    rst_n         = 1'b0;
    slot_valid    = '0;
    foreach (slot[i]) slot[i] = '0;
    dec_ready     = 1'b0;
    flush_all     = 1'b0;
    fetch_flush   = '0;
    context_value = '0;
    context_value.priv = PRIV_M;
    cfg           = '0;
    build_stimulus();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    foreach (groups[g]) begin
      decode_item group[$];
      group = groups[g];
      @(negedge clk);
      slot_valid = '0;
      context_value.priv = group[0].priv;
      foreach (group[i]) begin
        slot_valid[i] = 1'b1;
        slot[i]       = group[i].slot_value;
      end
      do @(posedge clk); while (!slot_ready);

      // Nothing follows a fault uop, and the back end redirects once the
      // fault uop has left decode
      fault_at = -1;
      foreach (group[i]) begin
        if (fault_at < 0) expected_queue.push_back(group[i]);
        if ((fault_at < 0) && (group[i].expected.cls == CLS_FAULT)) fault_at = i;
      end
      if (fault_at >= 0) begin
        @(negedge clk);
        slot_valid = '0;
        while (expected_queue.size() != 0) @(negedge clk);
        repeat ($urandom % 4) @(negedge clk);
        flush_all = 1'b1;
        @(negedge clk);
        flush_all = 1'b0;
        fault_stops++;
      end
    end
    @(negedge clk);
    slot_valid = '0;

    repeat (2000) begin
      @(posedge clk);
      if (expected_queue.size() == 0) break;
    end

    $display("decode_ref: %0d uops checked, %0d faults, %0d of them by privilege, %0d stops, %0d compressed, %0d errors, %0d left",
             checked, faults_checked, priv_faults, fault_stops, rvc_checked, errors,
             expected_queue.size());
    if (errors == 0 && expected_queue.size() == 0 && checked > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  end

endmodule
