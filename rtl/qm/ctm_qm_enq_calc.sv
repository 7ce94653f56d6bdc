// =============================================================================
// ctm_qm_enq_calc.sv : slot and node plan of one packet
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_enq_calc
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
(
  input  qm_tail_t tail_i,
  input  epoch_t   epoch_i,
  input  logic     bad_i,
  // verilator lint_off UNUSEDSIGNAL
  input  adm_res_t pkt_i,
  // verilator lint_on UNUSEDSIGNAL
  output qm_ctx_t  ctx_o,
  output qm_tail_t next_o
);

  logic                fresh;
  start_mode_e         mode;
  slot_t               start;
  slot_pos6_t          pos_end;
  slot_pos6_t          pos_last;
  record_count_t       records;
  slot_count_t         last_fill;
  slot_count_t         first_end;
  logic                pol;
  logic          [2:0] last_beats;
  qm_body_t            base;
  qm_body_t            body_first;
  qm_body_t            body_last;

  // ---------------------------------------------------------------------------
  // Start position
  // ---------------------------------------------------------------------------
  assign fresh = bad_i || !tail_i.valid || (tail_i.epoch != epoch_i);

  always_comb begin
    if (fresh) begin
      mode = StartFresh;
    end else if (tail_i.body.fill >= slot_count_t'(SlotsPerNode)) begin
      mode = StartAppend;
    end else begin
      mode = StartContinue;
    end
  end

  assign start      = (mode == StartContinue) ? tail_i.body.fill[SlotWidth-1:0] : '0;
  assign pos_end    = slot_pos6_t'(start) + slot_pos6_t'(pkt_i.cells);
  assign pos_last   = pos_end - slot_pos6_t'(1);
  assign records    = record_count_t'(pos_last >> SlotWidth) + record_count_t'(1);
  assign last_fill  = slot_count_t'(pos_last[SlotWidth-1:0]) + slot_count_t'(1);
  assign first_end  = (records == record_count_t'(1)) ? last_fill : slot_count_t'(SlotsPerNode);
  assign pol        = !tail_i.pol;
  assign last_beats = 3'(pkt_last_beats(pkt_i.length) - beats_t'(1));
  assign base       = (mode == StartContinue) ? tail_i.body : '0;

  // ---------------------------------------------------------------------------
  // Entry of the first node and of the last node
  // ---------------------------------------------------------------------------
  // The sums do not wait for the start decision, which only selects them
  logic [CumBytesWidth-1:0] sum_bytes;
  logic [CumCellsWidth-1:0] sum_cells;

  assign sum_bytes = tail_i.body.cum_bytes + CumBytesWidth'(pkt_i.length);
  assign sum_cells = tail_i.body.cum_cells + CumCellsWidth'(pkt_i.cells);

  always_comb begin
    body_first           = base;
    body_first.fill      = first_end;
    body_first.cum_bytes = (mode == StartContinue) ? sum_bytes : CumBytesWidth'(pkt_i.length);
    body_first.cum_cells = (mode == StartContinue) ? sum_cells : CumCellsWidth'(pkt_i.cells);
    for (int unsigned slot = 0; slot < SlotsPerNode; slot++) begin
      if ((slot_count_t'(slot) >= slot_count_t'(start)) && (slot_count_t'(slot) < first_end)) begin
        body_first.ami[slot] = pol;
      end
    end
    body_first.in_port[start] = pkt_i.in_port;
    if (records == record_count_t'(1)) begin
      body_first.last_beats[pos_last[SlotWidth-1:0]] = last_beats;
    end
  end

  always_comb begin
    body_last      = '0;
    body_last.fill = last_fill;
    for (int unsigned slot = 0; slot < SlotsPerNode; slot++) begin
      body_last.ami[slot] = (slot_count_t'(slot) < last_fill) && pol;
    end
    body_last.last_beats[pos_last[SlotWidth-1:0]] = last_beats;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    ctx_o            = '0;
    ctx_o.valid      = 1'b1;
    ctx_o.queue      = pkt_i.queue;
    ctx_o.pipe       = pkt_i.pipe;
    ctx_o.in_port    = pkt_i.in_port;
    ctx_o.length     = pkt_i.length;
    ctx_o.ecn        = pkt_i.ecn;
    ctx_o.cells      = pkt_i.cells;
    ctx_o.stg_line   = pkt_i.stg_line;
    ctx_o.nodes      = pkt_i.nodes;
    ctx_o.seq        = tail_i.count + pkt_count_t'(1);
    ctx_o.mode       = mode;
    ctx_o.tail_node  = tail_i.node;
    ctx_o.old_body   = tail_i.body;
    ctx_o.first_slot = start;
    ctx_o.records    = records;
    ctx_o.last_fill  = last_fill;
    ctx_o.pol        = pol;
    ctx_o.epoch      = epoch_i;
    ctx_o.body_first = body_first;
    ctx_o.body_last  = body_last;
  end

  // The node of the new tail is known here only when the packet stays in the
  // old tail node. Otherwise the node stage fills it in.
  always_comb begin
    next_o       = '0;
    next_o.valid = 1'b1;
    next_o.epoch = epoch_i;
    next_o.node  = tail_i.node;
    next_o.pol   = pol;
    next_o.count = ctx_o.seq;
    next_o.body  = (records == record_count_t'(1)) ? body_first : body_last;
  end

endmodule
