// ============================================================================
// flu_ftq_tail.sv
// Allocation, tail and retire pointers of the queue
// ============================================================================

module flu_ftq_tail
  import flu_pkg::*;
  import flu_ftq_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // --------------------------------------------------------------------------
  // Queue state
  // --------------------------------------------------------------------------
  input  logic                         started_i,
  input  logic                         alloc_space_i,
  input  ftq_ptr_t                     head_i,
  input  ftq_ptr_t                     retire_i,
  input  ftq_ptr_t                     tail_i,
  output ftq_ptr_t                     retire_next_o,
  output ftq_ptr_t                     tail_next_o,

  // --------------------------------------------------------------------------
  // Flush requests
  // --------------------------------------------------------------------------
  input  logic                         redirect_valid_i,
  input  logic                         resolve_valid_i,
  input  resolve_kind_e                resolve_kind_i,
  input  logic                         dec_redirect_valid_i,
  input  ftq_ptr_t                     dec_redirect_ftq_i,
  input  logic                         decode_quiet_i,
  input  logic [UpdatePorts-1:0]       update_valid_i,
  input  bp_update_t                   update_i            [UpdatePorts],

  // --------------------------------------------------------------------------
  // Selected flush
  // --------------------------------------------------------------------------
  input  logic                         src_decode_i,
  input  logic                         restart_take_i,
  input  ftq_ptr_t                     restart_tail_i,
  input  logic                         override_any_i,
  input  logic [UpdatePorts-1:0]       override_rank_i,
  input  ftq_ptr_t                     override_tail_i     [UpdatePorts],
  output ftq_ptr_t                     override_rank_tail_o,
  output ftq_ptr_t                     decode_tail_o,

  // --------------------------------------------------------------------------
  // Allocation and retire
  // --------------------------------------------------------------------------
  input  logic [PredWindows-1:0]       bp_alloc_valid_i,
  output logic                         bp_alloc_ready_o,
  output logic [PredWindows-1:0]       alloc_fire_o,
  input  logic                         retire_fire_i,
  input  ftq_ptr_t                     retire_ftq_i,
  output logic                         retire_take_o,
  output ftq_ptr_t                     retire_step_o
);

`include "flu_assert.svh"

  localparam logic [FtqIdxWidth:0] One = (FtqIdxWidth + 1)'(1);

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------

  logic                    strong_block;
  logic                    override_block;
  logic                    alloc_room;
  ftq_ptr_t                alloc_tail;
  ftq_ptr_t                tail_d;
  ftq_ptr_t                retire_d;

  // Any flush request blocks allocation, checked or not, to keep the
  // inputs' range compare out of the ready path.
  always_comb begin
    strong_block   = redirect_valid_i
                     || (resolve_valid_i && (resolve_kind_i == RES_MISPREDICT))
                     || (dec_redirect_valid_i && !decode_quiet_i);
    override_block = 1'b0;
    for (int port = 0; port < UpdatePorts; port++) begin
      override_block = override_block || (update_valid_i[port] && update_i[port].overrides);
    end
  end

  assign alloc_room       = started_i && alloc_space_i && !strong_block;
  assign bp_alloc_ready_o = alloc_room && !override_block;
  assign alloc_fire_o     = bp_alloc_valid_i & {PredWindows{bp_alloc_ready_o}};

  // Tail after this cycle's allocation, from the contiguous valid bits
  always_comb begin
    alloc_tail = tail_i;
    for (int k = 0; k < PredWindows; k++) begin
      if (bp_alloc_valid_i[k]) begin
        alloc_tail = ftq_inc(tail_i, (FtqIdxWidth + 1)'(k + 1));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tail and retire pointers
  // --------------------------------------------------------------------------

  logic      retire_take;
  ftq_ptr_t  retire_inc;
  ftq_ptr_t  retire_step;
  ftq_ptr_t  decode_tail;
  ftq_ptr_t  decode_retire;
  ftq_ptr_t  override_retire [UpdatePorts];
  ftq_ptr_t  override_rank_tail;
  ftq_ptr_t  override_rank_retire;

  assign retire_take = retire_fire_i
                       && ftq_live(ftq_live_bounds(retire_i, tail_i), retire_ftq_i);
  assign retire_inc  = ftq_inc(retire_ftq_i, One);
  assign retire_step = retire_take ? retire_inc : retire_i;
  assign decode_tail = ftq_inc(dec_redirect_ftq_i, One);

  // A decode redirect or an override can name an entry that retires in the
  // same cycle, so the retire pointer is clamped to its new tail. A
  // resolution cannot (asserted), and a trap-and-redirect cuts at the retire
  // pointer itself. Each clamp is compared with both retire steps, and the
  // retire take picks one.
  function automatic ftq_ptr_t retire_clamp(ftq_ptr_t cut_tail, logic take, ftq_ptr_t stepped,
                                             ftq_ptr_t held, ftq_ptr_t base);
    logic below_step;
    below_step = take ? ftq_below(cut_tail, stepped, base) : ftq_below(cut_tail, held, base);
    return below_step ? cut_tail : (take ? stepped : held);
  endfunction

  assign decode_retire = retire_clamp(decode_tail, retire_take, retire_inc, retire_i, head_i);

  for (genvar port = 0; port < UpdatePorts; port++) begin : g_override_retire
    assign override_retire[port] = retire_clamp(override_tail_i[port], retire_take, retire_inc,
                                                retire_i, head_i);
  end

  // The rank selects the override's pointers without waiting for the
  // back-end and decode sources, which win before them in every use
  always_comb begin
    override_rank_tail   = '0;
    override_rank_retire = '0;
    for (int port = 0; port < UpdatePorts; port++) begin
      override_rank_tail   = override_rank_tail | ({$bits(ftq_ptr_t){override_rank_i[port]}}
                                                   & override_tail_i[port]);
      override_rank_retire = override_rank_retire | ({$bits(ftq_ptr_t){override_rank_i[port]}}
                                                     & override_retire[port]);
    end
  end

  // An override request that is not live still holds back allocation
  always_comb begin
    if (restart_take_i) begin
      tail_d = restart_tail_i;
    end else if (override_any_i) begin
      tail_d = override_rank_tail;
    end else if (override_block) begin
      tail_d = tail_i;
    end else if (alloc_room) begin
      tail_d = alloc_tail;
    end else begin
      tail_d = tail_i;
    end

    if (src_decode_i) begin
      retire_d = decode_retire;
    end else if (override_any_i) begin
      retire_d = override_rank_retire;
    end else begin
      retire_d = retire_step;
    end
  end

  assign retire_take_o        = retire_take;
  assign retire_step_o        = retire_step;
  assign decode_tail_o        = decode_tail;
  assign override_rank_tail_o = override_rank_tail;
  assign tail_next_o          = tail_d;
  assign retire_next_o        = retire_d;

  // Fields the pointers do not use
  logic unused_fields;

  always_comb begin
    unused_fields = 1'b0;
    for (int port = 0; port < UpdatePorts; port++) begin
      unused_fields = unused_fields ^ (^{update_i[port].ftq, update_i[port].window,
                                         update_i[port].ckpt, update_i[port].meta});
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(NoAllocOnFlush_A, strong_block |-> !bp_alloc_ready_o)
  `FLU_ASSERT(DecodeRetireClamp_A,
              src_decode_i
              |-> (decode_retire == (ftq_before(decode_tail, retire_step, head_i) ? decode_tail :
                                                                                   retire_step)))
  `FLU_ASSERT(NoAllocOnOverride_A, override_block |-> !bp_alloc_ready_o)

  `FLU_COVER(TripleAlloc_C, alloc_fire_o == '1)

endmodule
