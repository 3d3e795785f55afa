// ============================================================================
// flu_pkg.sv
// Shared parameters, uop format and port types
// ============================================================================

package flu_pkg;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  // FLU_FORMAL selects the reduced sizes used by the proofs. Every derived
  // width below follows from these few values, so both builds elaborate.
`ifdef FLU_FORMAL
  localparam int unsigned FtqDepth      = 4;
  localparam int unsigned WindowBytes   = 8;
  localparam int unsigned UcSets        = 2;
  localparam int unsigned UcWays        = 2;
  localparam int unsigned IcSets        = 2;
  localparam int unsigned IcWays        = 2;
`else
  localparam int unsigned FtqDepth      = 64;
  localparam int unsigned WindowBytes   = 32;
  localparam int unsigned UcSets        = 64;
  localparam int unsigned UcWays        = 8;
  localparam int unsigned IcSets        = 64;
  localparam int unsigned IcWays        = 8;
`endif

  localparam int unsigned Xlen          = 64;
  localparam int unsigned VaWidth       = 48;
  localparam int unsigned PaWidth       = 48;
  localparam int unsigned AsidWidth     = 16;
  localparam int unsigned PpnWidth      = 44;

  localparam int unsigned FtqIdxWidth   = $clog2(FtqDepth);
  localparam int unsigned Parcels       = WindowBytes / 2;
  localparam int unsigned ParcelWidth   = $clog2(Parcels);
  localparam int unsigned OffsetWidth   = ParcelWidth + 1;
  localparam int unsigned WindowBits    = WindowBytes * 8;
  localparam int unsigned WindowLsb     = $clog2(WindowBytes);
  localparam int unsigned LineBytes     = 2 * WindowBytes;
  localparam int unsigned LineLsb       = $clog2(LineBytes);
  localparam int unsigned LineAddrWidth = PaWidth - LineLsb;
  localparam int unsigned WindowAddrWidth = VaWidth - WindowLsb;

  localparam int unsigned IcSetWidth    = $clog2(IcSets);
  localparam int unsigned IcWayWidth    = $clog2(IcWays);
  localparam int unsigned UcSetWidth    = $clog2(UcSets);
  localparam int unsigned UcWayWidth    = $clog2(UcWays);
  localparam int unsigned UcUopsPerWay  = 8;
  localparam int unsigned UcMaxWays     = 3;

  localparam int unsigned RenameWidth   = 6;
  localparam int unsigned DecodeWidth   = 6;
  localparam int unsigned DeliverWidth  = 8;
  localparam int unsigned SeqWidth      = 4;
  localparam int unsigned FuseMax       = 3;
  localparam int unsigned UqDepth       = 128;
  localparam int unsigned LoopMaxUops   = 64;
  localparam int unsigned FetchBufWindows = 4;

  localparam int unsigned ItlbEntries   = 48;
  localparam int unsigned MissBuffers   = 8;
  localparam int unsigned MissIdWidth   = $clog2(MissBuffers);
  localparam int unsigned AxiDataWidth  = 256;

  localparam int unsigned PredWindows   = 3;
  localparam int unsigned L0BtbEntries  = 32;
  localparam int unsigned BtbEntries    = 4096;
  localparam int unsigned BtbBanks      = 4;
  localparam int unsigned TageTables    = 6;
  localparam int unsigned IndEntries    = 512;
  localparam int unsigned RasDepth      = 32;
  localparam int unsigned RasPtrWidth   = $clog2(RasDepth);
  localparam int unsigned GhistWidth    = 64;
  localparam int unsigned BpMetaWidth   = 64;

  localparam int unsigned SpDeltaWidth  = 12;
  localparam int unsigned VsetTagWidth  = 3;
  localparam int unsigned CrackWidth    = 5;
  localparam int unsigned RegIdxWidth   = 6;
  localparam int unsigned OpWidth       = 10;
  localparam int unsigned CrackClassWidth = 58;

  localparam int unsigned CfgAddrWidth  = 12;
  localparam int unsigned CfgDataWidth  = 32;

  // --------------------------------------------------------------------------
  // Basic types
  // --------------------------------------------------------------------------

  typedef logic [VaWidth-1:0]                 vaddr_t;
  typedef logic [PaWidth-1:0]                 paddr_t;
  typedef logic [WindowAddrWidth-1:0]         window_addr_t;
  typedef logic [LineAddrWidth-1:0]           line_addr_t;
  typedef logic [ParcelWidth-1:0]             parcel_t;
  // Parcel offset of an instruction in its entry's window; -1 marks an
  // instruction whose first half was carried in from the previous window.
  typedef logic signed [OffsetWidth-1:0]      offset_t;
  typedef logic signed [SpDeltaWidth-1:0]     sp_delta_t;
  typedef logic [AsidWidth-1:0]               asid_t;
  typedef logic [GhistWidth-1:0]              ghist_t;
  typedef logic [BpMetaWidth-1:0]             bp_meta_t;
  typedef logic [VsetTagWidth-1:0]            vset_tag_t;

  typedef struct packed {
    logic                   wrap;
    logic [FtqIdxWidth-1:0] idx;
  } ftq_ptr_t;

  typedef struct packed {
    logic [IcSetWidth-1:0] set;
    logic [IcWayWidth-1:0] way;
  } ic_ref_t;

  // --------------------------------------------------------------------------
  // Privilege and translation
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  typedef enum logic [3:0] {
    SATP_BARE = 4'd0,
    SATP_SV39 = 4'd8,
    SATP_SV48 = 4'd9
  } satp_mode_e;

  // Same field order as the satp CSR
  typedef struct packed {
    satp_mode_e           mode;
    asid_t                asid;
    logic [PpnWidth-1:0]  ppn;
  } satp_t;

  typedef struct packed {
    priv_e  priv;
    satp_t  satp;
    logic   single_step;
  } context_t;

  typedef struct packed {
    logic         addr_valid;
    vaddr_t       addr;
    logic         asid_valid;
    asid_t        asid;
  } sfence_t;

  // --------------------------------------------------------------------------
  // Control transfers
  // --------------------------------------------------------------------------

  typedef enum logic [2:0] {
    CF_NONE     = 3'd0,
    CF_BRANCH   = 3'd1,
    CF_JUMP     = 3'd2,
    CF_CALL     = 3'd3,
    CF_IND      = 3'd4,
    CF_IND_CALL = 3'd5,
    CF_RET      = 3'd6
  } cf_type_e;

  // --------------------------------------------------------------------------
  // Vector configuration
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic       vill;
    logic       vma;
    logic       vta;
    logic [2:0] vsew;
    logic [2:0] vlmul;
  } vtype_t;

  // Speculative vtype. While unknown, tag names the vsetvl whose return
  // will supply the value.
  typedef struct packed {
    logic       unknown;
    vset_tag_t  tag;
    vtype_t     vtype;
  } vstate_t;

  // --------------------------------------------------------------------------
  // Uop
  // --------------------------------------------------------------------------

  typedef enum logic [3:0] {
    CLS_NOP    = 4'd0,
    CLS_ALU    = 4'd1,
    CLS_MUL    = 4'd2,
    CLS_DIV    = 4'd3,
    CLS_BRANCH = 4'd4,
    CLS_JUMP   = 4'd5,
    CLS_LOAD   = 4'd6,
    CLS_STORE  = 4'd7,
    CLS_AMO    = 4'd8,
    CLS_FPU    = 4'd9,
    CLS_FDIV   = 4'd10,
    CLS_VSET   = 4'd11,
    CLS_VALU   = 4'd12,
    CLS_VMEM   = 4'd13,
    CLS_SYSTEM = 4'd14,
    CLS_FAULT  = 4'd15
  } uop_class_e;

  typedef enum logic [1:0] {
    RC_NONE = 2'd0,
    RC_INT  = 2'd1,
    RC_FP   = 2'd2,
    RC_VEC  = 2'd3
  } reg_class_e;

  typedef struct packed {
    reg_class_e             rclass;
    logic [RegIdxWidth-1:0] idx;
  } reg_t;

  typedef enum logic [2:0] {
    FUSE_NONE      = 3'd0,
    FUSE_LUI_ADDI  = 3'd1,
    FUSE_AUIPC_ADDI = 3'd2,
    FUSE_AUIPC_JALR = 3'd3,
    FUSE_AUIPC_LD  = 3'd4,
    FUSE_SLLI_SRLI = 3'd5,
    FUSE_SLLI_ADD  = 3'd6,
    FUSE_ADD_LD    = 3'd7
  } fuse_kind_e;

  // Where a fault uop's tval comes from
  typedef enum logic [1:0] {
    TVAL_ZERO     = 2'd0,
    TVAL_ENCODING = 2'd1,
    TVAL_PC       = 2'd2,
    TVAL_NEXT_PAGE = 2'd3
  } tval_sel_e;

  typedef struct packed {
    logic       vm;
    logic [2:0] nf;
    logic [2:0] eew;
  } vec_fields_t;

  // Cached form, at most 128 bits
  typedef struct packed {
    uop_class_e              cls;
    logic [OpWidth-1:0]      op;
    logic [2:0]              rm;
    reg_t                    dst;
    reg_t [2:0]              src;
    logic [31:0]             imm;
    offset_t                 offset;
    offset_t                 offset2;
    logic                    len32;
    logic                    len32_2;
    fuse_kind_e              fuse;
    logic                    mf_store;
    cf_type_e                cf;
    logic [CrackWidth-1:0]   crack_idx;
    logic [CrackWidth-1:0]   crack_cnt;
    vec_fields_t             vec;
    logic                    last;
    tval_sel_e               tval_sel;
  } uop_t;

  // Rename form
  typedef struct packed {
    uop_t         uop;
    ftq_ptr_t     ftq;
    logic [63:0]  pc;
    logic         pred_taken;
    logic [63:0]  pred_target;
    logic         entry_end;
    vstate_t      vstate;
    sp_delta_t    sp_delta;
  } rename_uop_t;

  // --------------------------------------------------------------------------
  // Operation codes
  // --------------------------------------------------------------------------

  // Operand rules for every class: src[0] is rs1, src[1] is rs2, src[2] is
  // rs3 or the old destination of a vector uop. x0 as a source or
  // destination is encoded RC_NONE. A source of RC_NONE reads zero in src[0]
  // and the immediate in src[1]. Immediates are sign-extended to 32 bits as
  // the instruction format defines them (U type already shifted left by 12,
  // shift amounts in imm[5:0], CSR address in imm[11:0] with the CSR
  // immediate in imm[16:12]).

  // CLS_ALU
  localparam logic [OpWidth-1:0] OP_ADD       = 10'd0;
  localparam logic [OpWidth-1:0] OP_SUB       = 10'd1;
  localparam logic [OpWidth-1:0] OP_SLL       = 10'd2;
  localparam logic [OpWidth-1:0] OP_SLT       = 10'd3;
  localparam logic [OpWidth-1:0] OP_SLTU      = 10'd4;
  localparam logic [OpWidth-1:0] OP_XOR       = 10'd5;
  localparam logic [OpWidth-1:0] OP_SRL       = 10'd6;
  localparam logic [OpWidth-1:0] OP_SRA       = 10'd7;
  localparam logic [OpWidth-1:0] OP_OR        = 10'd8;
  localparam logic [OpWidth-1:0] OP_AND       = 10'd9;
  localparam logic [OpWidth-1:0] OP_ADDW      = 10'd10;
  localparam logic [OpWidth-1:0] OP_SUBW      = 10'd11;
  localparam logic [OpWidth-1:0] OP_SLLW      = 10'd12;
  localparam logic [OpWidth-1:0] OP_SRLW      = 10'd13;
  localparam logic [OpWidth-1:0] OP_SRAW      = 10'd14;
  localparam logic [OpWidth-1:0] OP_LUI       = 10'd15;
  localparam logic [OpWidth-1:0] OP_AUIPC     = 10'd16;
  localparam logic [OpWidth-1:0] OP_LI        = 10'd17;
  localparam logic [OpWidth-1:0] OP_SHIFT_EXT = 10'd18;
  localparam logic [OpWidth-1:0] OP_SHIFT_ADD = 10'd19;
  localparam logic [OpWidth-1:0] OP_SP_SYNC   = 10'd20;
  localparam logic [OpWidth-1:0] OP_SP_ADJUST = 10'd21;

  // CLS_MUL and CLS_DIV: {word, funct3}
  localparam logic [OpWidth-1:0] OP_MULDIV_WORD = 10'h008;

  // CLS_BRANCH: funct3

  // CLS_JUMP
  localparam logic [OpWidth-1:0] OP_JAL        = 10'd0;
  localparam logic [OpWidth-1:0] OP_JALR       = 10'd1;
  localparam logic [OpWidth-1:0] OP_AUIPC_JALR = 10'd2;

  // CLS_LOAD and CLS_STORE: {indexed, pc_relative, fp, funct3}
  localparam logic [OpWidth-1:0] OP_MEM_FP      = 10'h008;
  localparam logic [OpWidth-1:0] OP_MEM_PCREL   = 10'h010;
  localparam logic [OpWidth-1:0] OP_MEM_INDEXED = 10'h020;

  // CLS_AMO: {aq, rl, funct5, funct3}

  // CLS_FPU and CLS_FDIV: funct7 of OP-FP with the rs2 field in imm[4:0];
  // fused multiply-add as OP_FMA + {opcode[3:2], fmt}; rm holds the
  // rounding mode field
  localparam logic [OpWidth-1:0] OP_FMA         = 10'h080;
  localparam logic [OpWidth-1:0] OP_FMV_X       = 10'h100;

  // CLS_VSET: imm holds zimm (and uimm in imm[14:10] for vsetivli)
  localparam logic [OpWidth-1:0] OP_VSETVLI  = 10'd0;
  localparam logic [OpWidth-1:0] OP_VSETIVLI = 10'd1;
  localparam logic [OpWidth-1:0] OP_VSETVL   = 10'd2;

  // CLS_VALU: {funct3, funct6}
  // CLS_VMEM: {store, mop, lumop or sumop}, width in vec.eew, nf in vec.nf

  // CLS_SYSTEM: sequencer ROM operations
  localparam logic [OpWidth-1:0] OP_CSRRW      = 10'd1;
  localparam logic [OpWidth-1:0] OP_CSRRS      = 10'd2;
  localparam logic [OpWidth-1:0] OP_CSRRC      = 10'd3;
  localparam logic [OpWidth-1:0] OP_CSRRWI     = 10'd5;
  localparam logic [OpWidth-1:0] OP_CSRRSI     = 10'd6;
  localparam logic [OpWidth-1:0] OP_CSRRCI     = 10'd7;
  localparam logic [OpWidth-1:0] OP_ECALL      = 10'd8;
  localparam logic [OpWidth-1:0] OP_EBREAK     = 10'd9;
  localparam logic [OpWidth-1:0] OP_MRET       = 10'd10;
  localparam logic [OpWidth-1:0] OP_SRET       = 10'd11;
  localparam logic [OpWidth-1:0] OP_WFI        = 10'd12;
  localparam logic [OpWidth-1:0] OP_FENCE_I    = 10'd13;
  localparam logic [OpWidth-1:0] OP_SFENCE_VMA = 10'd14;
  localparam logic [OpWidth-1:0] OP_FENCE      = 10'd15;
  localparam logic [OpWidth-1:0] OP_DRAIN      = 10'd16;

  // CLS_FAULT: exception cause
  localparam logic [OpWidth-1:0] OP_FAULT_FETCH_ACCESS = 10'd1;
  localparam logic [OpWidth-1:0] OP_FAULT_ILLEGAL      = 10'd2;
  localparam logic [OpWidth-1:0] OP_FAULT_FETCH_PAGE   = 10'd12;

  // --------------------------------------------------------------------------
  // Back-end ports
  // --------------------------------------------------------------------------

  typedef enum logic [0:0] {
    RES_MISPREDICT = 1'b0,
    RES_VTYPE      = 1'b1
  } resolve_kind_e;

  typedef struct packed {
    resolve_kind_e  kind;
    ftq_ptr_t       ftq;
    offset_t        offset;
    logic           len32;
    cf_type_e       cf;
    logic           taken;
    logic [63:0]    target;
    vstate_t        vstate;
    sp_delta_t      sp_delta;
  } resolve_t;

  typedef enum logic [2:0] {
    RDR_TRAP          = 3'd0,
    RDR_XRET          = 3'd1,
    RDR_FENCE_I       = 3'd2,
    RDR_SFENCE_VMA    = 3'd3,
    RDR_CSR_REFETCH   = 3'd4,
    RDR_FUSE_SUPPRESS = 3'd5,
    RDR_REFETCH       = 3'd6
  } redirect_kind_e;

  typedef struct packed {
    redirect_kind_e kind;
    logic [63:0]    target;
    logic           ftq_valid;
    ftq_ptr_t       ftq;
    offset_t        offset;
    priv_e          priv;
    satp_t          satp;
    logic           single_step;
    logic           sfence_addr_valid;
    logic [63:0]    sfence_addr;
    logic           sfence_asid_valid;
    asid_t          sfence_asid;
    vstate_t        vstate;
    sp_delta_t      sp_delta;
  } redirect_t;

  // --------------------------------------------------------------------------
  // Walker port
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [VaWidth-13:0]  vpn;
    satp_t                satp;
  } walk_req_t;

  // level: 0 = 4 KiB, 1 = 2 MiB, 2 = 1 GiB, 3 = 512 GiB leaf
  typedef struct packed {
    logic [PpnWidth-1:0]  ppn;
    logic [1:0]           level;
    logic                 x;
    logic                 u;
    logic                 g;
    logic                 a;
    logic                 page_fault;
    logic                 access_fault;
  } walk_resp_t;

  // --------------------------------------------------------------------------
  // Configuration and events
  // --------------------------------------------------------------------------

  localparam logic [CfgAddrWidth-1:0] CFG_DISABLE      = 12'h000;
  localparam logic [CfgAddrWidth-1:0] CFG_FUSE_DISABLE = 12'h004;
  localparam logic [CfgAddrWidth-1:0] CFG_STATUS       = 12'h008;
  localparam logic [CfgAddrWidth-1:0] CFG_ID           = 12'h00C;

  typedef struct packed {
    logic       l0_btb_off;
    logic       tage_off;
    logic       ind_off;
    logic       ras_off;
    logic       uop_cache_off;
    logic       loop_buffer_off;
    logic       fusion_off;
    logic       sp_tracker_off;
    logic       prefetch_off;
    logic [6:0] fuse_pair_off;
  } cfg_t;

  typedef struct packed {
    logic [3:0] uops_uop_cache;
    logic [3:0] uops_decoder;
    logic [3:0] uops_rom;
    logic [3:0] uops_loop;
    logic [2:0] rename_empty_slots;
    logic       icache_miss;
    logic       itlb_miss;
    logic       uop_cache_miss;
    logic       path_switch;
    logic       tag_parity_error;
    logic       data_parity_error;
    logic       bp1_override;
    logic       bp2_override;
    logic       decode_redirect;
    logic       backend_redirect;
  } event_t;

  // --------------------------------------------------------------------------
  // Predictor and FTQ
  // --------------------------------------------------------------------------

  typedef struct packed {
    ghist_t                 ghist;
    logic [RasPtrWidth-1:0] ras_ptr;
    vaddr_t                 ras_top;
  } bp_ckpt_t;

  // One window as predicted; end is the last parcel that belongs to the entry
  typedef struct packed {
    vaddr_t     pc;
    parcel_t    end_parcel;
    logic       taken;
    cf_type_e   cf;
    vaddr_t     target;
  } bp_window_t;

  // BP1 or BP2 correction of an allocated entry; entries after it are dropped
  // when overrides is set
  typedef struct packed {
    ftq_ptr_t   ftq;
    bp_window_t window;
    logic       overrides;
    bp_ckpt_t   ckpt;
    bp_meta_t   meta;
  } bp_update_t;

  // Restart of the predictor after a flush
  typedef struct packed {
    vaddr_t     pc;
    ftq_ptr_t   next_ftq;
    bp_ckpt_t   ckpt;
    logic       apply;
    cf_type_e   cf;
    logic       taken;
    vaddr_t     return_addr;
    // BTB records at the parcel of pc are stale. The restart's first group
    // ignores them and the predictor clears them.
    logic       stale_start;
  } bp_restart_t;

  // Training record of a retired entry
  typedef struct packed {
    vaddr_t               pc;
    parcel_t              end_parcel;
    logic                 taken;
    cf_type_e             cf;
    vaddr_t               target;
    logic [Parcels-1:0]   branch_mask;
    logic                 mispredict;
    parcel_t              mispredict_parcel;
    ghist_t               ghist;
    bp_meta_t             meta;
  } bp_train_t;

  // Entry information read by fetch, aligner and the output stage
  typedef struct packed {
    window_addr_t window;
    offset_t      start;
    parcel_t      end_parcel;
    logic         final_end;
    logic         taken;
    cf_type_e     cf;
    vaddr_t       target;
  } ftq_info_t;

  // --------------------------------------------------------------------------
  // Fetch path
  // --------------------------------------------------------------------------

  typedef struct packed {
    ftq_ptr_t   ftq;
    vaddr_t     pc;
    logic       carried;
    logic       redirect;
    // Set when the redirect target's bits above the virtual address do not
    // extend it in the new translation mode, so the fetch faults
    logic       noncanonical;
  } fetch_req_t;

  typedef enum logic [1:0] {
    FF_NONE         = 2'd0,
    FF_PAGE_FAULT   = 2'd1,
    FF_ACCESS_FAULT = 2'd2
  } fetch_fault_e;

  typedef struct packed {
    ftq_ptr_t           ftq;
    window_addr_t       window;
    parcel_t            start;
    logic               redirect;
    logic [WindowBits-1:0] data;
    fetch_fault_e       fault;
    ic_ref_t            ic;
    // First parcel of the next window, read with a redirect to the last
    // parcel so that a straddling first instruction costs no cycle
    logic               next_valid;
    logic [15:0]        next_parcel;
    fetch_fault_e       next_fault;
    ic_ref_t            next_ic;
  } fetch_resp_t;

  typedef struct packed {
    logic               valid;
    logic               all;
    ftq_ptr_t           from;
  } fetch_flush_t;

  typedef struct packed {
    logic [31:0]  inst;
    logic         rvc;
    ftq_ptr_t     ftq;
    offset_t      offset;
    vaddr_t       pc;
    logic         entry_end;
    logic         pred_taken;
    vaddr_t       pred_target;
    fetch_fault_e fault;
    logic         fault_next_page;
    // The entry's predicted-taken end lies on the first parcel of this 32-bit
    // instruction (a false hit). With offset 15 the slot holds only that
    // first half and is not an instruction.
    logic         end_split;
  } inst_slot_t;

  typedef struct packed {
    uop_t         uop;
    ftq_ptr_t     ftq;
    logic         entry_end;
    logic         rom;
    logic         vec_crack;
    logic         vset;
    // Crack class found by the decoder (crack_class_t of flu_seq_pkg)
    logic [CrackClassWidth-1:0] crack;
  } dec_uop_t;

  typedef enum logic [1:0] {
    DRD_MISSED_JUMP  = 2'd0,
    DRD_WRONG_TARGET = 2'd1,
    DRD_FALSE_HIT    = 2'd2
  } dec_redirect_kind_e;

  typedef struct packed {
    dec_redirect_kind_e kind;
    ftq_ptr_t           ftq;
    offset_t            offset;
    parcel_t            end_parcel;
    logic               taken;
    cf_type_e           cf;
    vaddr_t             target;
    vaddr_t             return_addr;
    // The target is a straddling instruction whose first parcel was the
    // false end, so the predictor's record at that parcel is stale
    logic               stale_start;
  } dec_redirect_t;

  typedef struct packed {
    ftq_ptr_t   ftq;
    parcel_t    end_parcel;
    cf_type_e   cf;
  } dec_cf_t;

  typedef struct packed {
    uop_t       uop;
    ftq_ptr_t   ftq;
    vstate_t    vstate;
    sp_delta_t  sp_delta;
    logic       from_rom;
    logic       from_uop_cache;
  } uq_uop_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function automatic logic ftq_older(ftq_ptr_t a, ftq_ptr_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx > b.idx);
  endfunction

  function automatic ftq_ptr_t ftq_inc(ftq_ptr_t a, logic [FtqIdxWidth:0] step);
    return ftq_ptr_t'({a.wrap, a.idx} + step);
  endfunction

endpackage
