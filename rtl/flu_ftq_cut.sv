// ============================================================================
// flu_ftq_cut.sv
// Corrections, cuts and decode and sequencer intake
// ============================================================================

module flu_ftq_cut
  import flu_pkg::*;
  import flu_ftq_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // --------------------------------------------------------------------------
  // Queue state
  // --------------------------------------------------------------------------
  input  ftq_ptr_t                     head_i,
  input  ftq_live_t                    live_i,
  input  fetch_flush_t                 fetch_flush_i,
  input  logic                         legacy_flush_i,
  input  logic                         lb_hold_i,

  // --------------------------------------------------------------------------
  // Selected flush
  // --------------------------------------------------------------------------
  input  logic                         redirect_fire_i,
  input  redirect_t                    redirect_i,
  input  resolve_t                     resolve_i,
  input  dec_redirect_t                dec_redirect_i,
  input  logic                         resolve_cut_i,
  input  logic                         decode_cut_i,
  input  logic                         src_resolve_i,
  input  logic                         src_decode_i,
  output logic                         decode_quiet_o,

  // --------------------------------------------------------------------------
  // Predictor corrections
  // --------------------------------------------------------------------------
  input  bp_update_t                   update_i            [UpdatePorts],
  output logic [UpdatePorts-1:0]       update_take_o,

  // --------------------------------------------------------------------------
  // Cut
  // --------------------------------------------------------------------------
  input  window_addr_t                 branch_window_i,
  output logic                         cut_valid_o,
  output ftq_cut_t                     cut_o,
  output vaddr_t                       resolve_return_o,

  // --------------------------------------------------------------------------
  // Decode and sequencer
  // --------------------------------------------------------------------------
  input  logic [DecodeWidth-1:0]       dec_cf_valid_i,
  input  dec_cf_t                      dec_cf_i            [DecodeWidth],
  output logic [DecodeWidth-1:0]       branch_take_o,
  input  logic                         seq_ckpt_valid_i,
  input  ftq_ptr_t                     seq_ckpt_ftq_i,
  output logic                         seq_take_o,
  output logic                         untrain_valid_o
);

`include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Decode quiet
  // --------------------------------------------------------------------------

  logic decode_quiet;

  // Ignore decode output while a full fetch-side flush is on the wires,
  // because it belongs to the flushed path.
  assign decode_quiet = (fetch_flush_i.valid && fetch_flush_i.all) || legacy_flush_i || lb_hold_i;

  assign decode_quiet_o = decode_quiet;

  // --------------------------------------------------------------------------
  // Corrections and cuts
  // --------------------------------------------------------------------------

  parcel_t       resolve_end;
  vaddr_t        resolve_return;
  window_addr_t  branch_window_next;

  // The window is read by the resolution's pointer late in the cycle, so its
  // increment takes the carries from a prefix tree instead of a ripple chain
  function automatic window_addr_t window_inc(window_addr_t window);
    window_addr_t carry;
    carry = {window[WindowAddrWidth-2:0], 1'b1};
    for (int span = 1; span < WindowAddrWidth; span = span * 2) begin
      for (int bit_index = WindowAddrWidth - 1; bit_index >= span; bit_index--) begin
        carry[bit_index] = carry[bit_index] && carry[bit_index-span];
      end
    end
    return window ^ carry;
  endfunction

  assign branch_window_next = window_inc(branch_window_i);

  // Corrections land only on entries older than the cut. A cut by decode or
  // the back end replaces any correction of its own entry. The take ignores
  // the predictor's valid bits and overrides, which arrive late. Every valid
  // update lies at or before its own override, and a BP1 update beside a BP2
  // override names an entry that the override drops, where the write is
  // never read.
  // Each pointer is compared with every cut in parallel, and the cut found
  // picks the result.
  function automatic logic update_below_cut(ftq_ptr_t ptr);
    logic below_resolve;
    logic below_decode;
    below_resolve = ftq_below(ptr, resolve_i.ftq, head_i);
    below_decode  = ftq_below(ptr, dec_redirect_i.ftq, head_i);
    if (redirect_fire_i) begin
      return 1'b0;
    end else if (resolve_cut_i) begin
      return below_resolve;
    end else if (decode_cut_i) begin
      return below_decode;
    end
    return 1'b1;
  endfunction

  always_comb begin
    for (int port = 0; port < UpdatePorts; port++) begin
      update_take_o[port] = ftq_live(live_i, update_i[port].ftq)
                            && update_below_cut(update_i[port].ftq);
    end
  end

  // The branch's last parcel follows from its echoed offset and length. A
  // 32-bit transfer at offset -1 ends on parcel 0.
  always_comb begin
    logic signed [OffsetWidth:0] last;

    last = (OffsetWidth + 1)'(resolve_i.offset) + (OffsetWidth + 1)'(resolve_i.len32);
    resolve_end = (last < 0) ? '0 : parcel_t'(last);
    if (resolve_end == parcel_t'(Parcels - 1)) begin
      resolve_return = {branch_window_next, {WindowLsb{1'b0}}};
    end else begin
      resolve_return = {branch_window_i, resolve_end + parcel_t'(1), 1'b0};
    end
  end

  assign resolve_return_o = resolve_return;

  always_comb begin
    cut_valid_o = src_resolve_i || src_decode_i;
    if (src_resolve_i) begin
      cut_o = '{
        ftq:        resolve_i.ftq,
        pred:       '{
          end_parcel: resolve_end,
          taken:      resolve_i.taken,
          cf:         resolve_i.cf,
          target:     resolve_i.target[VaWidth-1:0]
        },
        mispredict: 1'b1
      };
    end else begin
      cut_o = '{
        ftq:        dec_redirect_i.ftq,
        pred:       '{
          end_parcel: dec_redirect_i.end_parcel,
          taken:      dec_redirect_i.taken,
          cf:         dec_redirect_i.cf,
          target:     dec_redirect_i.target
        },
        mispredict: 1'b0
      };
    end
  end

  // --------------------------------------------------------------------------
  // Decode and sequencer writes
  // --------------------------------------------------------------------------

  logic [DecodeWidth-1:0] branch_take;

  // Decode-side writes stop with the flush that drops their path
  always_comb begin
    for (int k = 0; k < DecodeWidth; k++) begin
      branch_take[k] = dec_cf_valid_i[k] && !decode_quiet
                       && !redirect_fire_i
                       && ftq_live(live_i, dec_cf_i[k].ftq);
    end
  end

  assign branch_take_o = branch_take;
  assign seq_take_o    = seq_ckpt_valid_i && ftq_live(live_i, seq_ckpt_ftq_i);

  // Trap, fence.i and sfence.vma entries free without training
  assign untrain_valid_o = redirect_fire_i && redirect_i.ftq_valid
                           && ((redirect_i.kind == RDR_TRAP)
                               || (redirect_i.kind == RDR_FENCE_I)
                               || (redirect_i.kind == RDR_SFENCE_VMA))
                           && ftq_live(live_i, redirect_i.ftq);

  // Fields the cuts do not use
  logic unused_fields;

  assign unused_fields = ^{fetch_flush_i.from, redirect_i.target, redirect_i.offset,
                          redirect_i.priv, redirect_i.satp, redirect_i.single_step,
                          redirect_i.sfence_addr_valid, redirect_i.sfence_addr,
                          redirect_i.sfence_asid_valid, redirect_i.sfence_asid,
                          redirect_i.vstate, redirect_i.sp_delta, resolve_i.kind,
                          resolve_i.vstate, resolve_i.sp_delta, dec_redirect_i.kind,
                          dec_redirect_i.offset, dec_redirect_i.return_addr,
                          dec_redirect_i.stale_start};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(CutOneSource_A, !(src_resolve_i && src_decode_i))
  `FLU_ASSERT(WindowIncrement_A,
              src_resolve_i |-> (branch_window_next == branch_window_i + window_addr_t'(1)))
  `FLU_ASSERT(QuietNoBranch_A, decode_quiet |-> (branch_take == '0))

  // Only the carried half of a 32-bit instruction has offset -1, so the
  // clamp of a negative end parcel is never taken by a resolution
  `FLU_ASSERT(CarriedResolve32_A, src_resolve_i && (resolve_i.offset == '1) |-> resolve_i.len32)

endmodule
