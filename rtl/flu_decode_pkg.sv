// ============================================================================
// flu_decode_pkg.sv
// Types shared by predecode, aligner and decoders
// ============================================================================

package flu_decode_pkg;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Predecoded window
  // --------------------------------------------------------------------------

  localparam int unsigned PageWindowBits = 12 - WindowLsb;

  // mask_start marks instruction starts from the entry start. mask_carry marks
  // them for a window whose parcel 0 is the second half of a carried
  // instruction, and is only used when start is 0.
  typedef struct packed {
    ftq_ptr_t                 ftq;
    window_addr_t             window;
    parcel_t                  start;
    logic [Parcels-1:0][15:0] parcels;
    logic [Parcels-1:0]       is32;
    logic [Parcels-1:0]       mask_start;
    logic [Parcels-1:0]       mask_carry;
    fetch_fault_e             fault;
    logic                     next_valid;
    logic [15:0]              next_parcel;
    fetch_fault_e             next_fault;
  } pd_window_t;

  // --------------------------------------------------------------------------
  // Parcel masks of the aligner
  // --------------------------------------------------------------------------

  // Candidate counts are kept one-hot, one bit per value up to the decode
  // width and one for more, so that sums are AND-OR terms and a place is a
  // single bit
  localparam int unsigned AlignCountStates = DecodeWidth + 2;

  typedef logic [Parcels-1:0][AlignCountStates-1:0] parcel_counts_t;

  function automatic logic [Parcels-1:0] mask_lowest(logic [Parcels-1:0] mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic logic [Parcels-1:0] mask_up_to(parcel_t last);
    return {Parcels{1'b1}} >> (Parcels - 1 - int'(last));
  endfunction

  // Parcels up to the end of the last taken instruction, as a mask that is
  // set from the bottom, so that the next cycle masks without a decoder
  function automatic logic [Parcels-1:0] used_up_to(
      logic [Parcels-1:0] taken, logic [Parcels-1:0] is32, logic [Parcels-1:0] fallback);
    logic [Parcels-1:0] span;
    logic [Parcels-1:0] result;
    span = taken | ((taken & is32) << 1);
    for (int i = 0; i < Parcels; i++) begin
      result[i] = |(span >> i);
    end
    return (taken != '0) ? result : fallback;
  endfunction

  // --------------------------------------------------------------------------
  // Control-transfer facts of one decoded slot
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic    transfer;
    logic    direct;
    logic    jump;
    logic    target_match;
    vaddr_t  target;
    vaddr_t  next_pc;
    parcel_t end_parcel;
  } dec_cf_info_t;

  // --------------------------------------------------------------------------
  // Major opcodes
  // --------------------------------------------------------------------------

  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_MADD = 7'b1000011;
  localparam logic [6:0] OPC_MSUB = 7'b1000111;
  localparam logic [6:0] OPC_NMSUB = 7'b1001011;
  localparam logic [6:0] OPC_NMADD = 7'b1001111;
  localparam logic [6:0] OPC_OP_FP = 7'b1010011;
  localparam logic [6:0] OPC_OP_V = 7'b1010111;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // --------------------------------------------------------------------------
  // Register operands
  // --------------------------------------------------------------------------

  localparam reg_t RegNone = '{rclass: RC_NONE, idx: '0};

  function automatic reg_t reg_int(logic [4:0] number);
    return (number == 5'd0) ? RegNone : '{rclass: RC_INT, idx: {1'b0, number}};
  endfunction

  function automatic reg_t reg_fp(logic [4:0] number);
    return '{rclass: RC_FP, idx: {1'b0, number}};
  endfunction

  function automatic reg_t reg_vec(logic [4:0] number);
    return '{rclass: RC_VEC, idx: {1'b0, number}};
  endfunction

endpackage
