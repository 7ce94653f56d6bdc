// =============================================================================
// ctm_sram_chan.sv : AXI4 slave over one on-chip bank group
// =============================================================================

`include "ctm_assert.svh"

module ctm_sram_chan
  import ctm_pkg::*;
  import ctm_cfg_pkg::*;
#(
  parameter int unsigned Chan = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // Write channels
  input  logic   aw_valid_i,
  input  axi_a_t aw_i,
  output logic   aw_ready_o,
  input  logic   w_valid_i,
  input  axi_w_t w_i,
  output logic   w_ready_o,
  output logic   b_valid_o,
  output axi_b_t b_o,
  input  logic   b_ready_i,

  // Read channels
  input  logic   ar_valid_i,
  input  axi_a_t ar_i,
  output logic   ar_ready_o,
  output logic   r_valid_o,
  output axi_r_t r_o,
  input  logic   r_ready_i,

  // Corrected and uncorrected read errors, one waiting
  output logic     err_valid_o,
  output err_evt_t err_o,
  input  logic     err_ready_i,
  output logic     err_lost_o
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned BeatOffsetWidth = $clog2(BeatBytes);
  localparam int unsigned NodeBeatWidth = $clog2(SlotsPerNode * BeatsPerBuffer);
  localparam int unsigned BeatAddrWidth = ChanAddrWidth - BeatOffsetWidth;
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankWidth = $clog2(NumBanks);
  localparam int unsigned BankDepth = 1 << (BeatAddrWidth - BankWidth);
  localparam int unsigned ParityWidth = ctm_secded_pkg::parity_width(AxiDataWidth);
  localparam int unsigned CodeWidth = AxiDataWidth + ParityWidth + 1;
  localparam int unsigned AddrFifoDepth = 2;
  localparam int unsigned WFifoDepth = 2;
  localparam int unsigned BFifoDepth = 4;
  localparam int unsigned RFifoDepth = 4;

  typedef logic [BeatAddrWidth-1:0] beat_addr_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [BeatAddrWidth-BankWidth-1:0] row_t;
  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [AxiLenWidth-1:0] beat_count_t;

  typedef struct packed {
    code_t                   code;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } w_entry_t;

  typedef struct packed {
    axi_id_t     id;
    logic        last;
    node_index_t node;
  } read_tag_t;

  // Consecutive beats go to consecutive banks
  typedef struct packed {
    row_t  row;
    bank_t bank;
  } beat_loc_t;

  // ---------------------------------------------------------------------------
  // Port acceptance
  // ---------------------------------------------------------------------------
  // Ready stays low until the first clock after reset, so nothing is taken
  // while the control state is still being reset.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Request FIFOs
  // ---------------------------------------------------------------------------
  axi_a_t   aw_head;
  logic     aw_full;
  logic     aw_empty;
  logic     aw_pop;
  w_entry_t w_in;
  w_entry_t w_head;
  logic     w_full;
  logic     w_empty;
  logic     w_pop;
  axi_a_t   ar_head;
  logic     ar_full;
  logic     ar_empty;
  logic     ar_pop;

  logic [$clog2(AddrFifoDepth+1)-1:0] aw_count;
  logic [   $clog2(WFifoDepth+1)-1:0] w_count;
  logic [$clog2(AddrFifoDepth+1)-1:0] ar_count;

  assign aw_ready_o = active_q && !aw_full;
  assign w_ready_o  = active_q && !w_full;
  assign ar_ready_o = active_q && !ar_full;

  ctm_fifo #(
    .Depth(AddrFifoDepth),
    .Width($bits(axi_a_t))
  ) u_aw_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (aw_valid_i && aw_ready_o),
    .push_data_i(aw_i),
    .full_o     (aw_full),
    .pop_i      (aw_pop),
    .pop_data_o (aw_head),
    .empty_o    (aw_empty),
    .count_o    (aw_count)
  );

  // Check bits are added before the W FIFO, so the bank write data, which
  // drives every macro of the group, starts at the FIFO read mux.
  ctm_secded_enc #(
    .DataWidth(AxiDataWidth)
  ) u_enc (
    .data_i(w_i.data),
    .code_o(w_in.code)
  );

  assign w_in.strb = w_i.strb;
  assign w_in.last = w_i.last;

  ctm_fifo #(
    .Depth(WFifoDepth),
    .Width($bits(w_entry_t))
  ) u_w_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (w_valid_i && w_ready_o),
    .push_data_i(w_in),
    .full_o     (w_full),
    .pop_i      (w_pop),
    .pop_data_o (w_head),
    .empty_o    (w_empty),
    .count_o    (w_count)
  );

  ctm_fifo #(
    .Depth(AddrFifoDepth),
    .Width($bits(axi_a_t))
  ) u_ar_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (ar_valid_i && ar_ready_o),
    .push_data_i(ar_i),
    .full_o     (ar_full),
    .pop_i      (ar_pop),
    .pop_data_o (ar_head),
    .empty_o    (ar_empty),
    .count_o    (ar_count)
  );

  // ---------------------------------------------------------------------------
  // Write engine
  // ---------------------------------------------------------------------------
  beat_count_t                            write_beat_q;
  beat_loc_t                              write_addr;
  logic                                   write_final;
  logic                                   write_want;
  logic                                   write_go;
  logic                                   b_full;
  logic                                   b_empty;
  axi_b_t                                 b_in;
  axi_b_t                                 b_head;
  logic        [$clog2(BFifoDepth+1)-1:0] b_count;

  assign write_addr  = beat_loc_t'(beat_addr_t'(aw_head.addr >> BeatOffsetWidth) +
                                    beat_addr_t'(write_beat_q));
  assign write_final = (write_beat_q == aw_head.len);
  assign write_want = !aw_empty && !w_empty && !(write_final && b_full);
  assign w_pop = write_go;
  assign aw_pop = write_go && write_final;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_beat_q <= '0;
    end else if (write_go) begin
      write_beat_q <= write_final ? '0 : write_beat_q + beat_count_t'(1);
    end
  end

  assign b_in.id   = aw_head.id;
  assign b_in.resp = AxiRespOkay;

  ctm_fifo #(
    .Depth(BFifoDepth),
    .Width($bits(axi_b_t))
  ) u_b_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (write_go && write_final),
    .push_data_i(b_in),
    .full_o     (b_full),
    .pop_i      (b_valid_o && b_ready_i),
    .pop_data_o (b_head),
    .empty_o    (b_empty),
    .count_o    (b_count)
  );

  assign b_valid_o = !b_empty;
  assign b_o       = b_head;

  // ---------------------------------------------------------------------------
  // Read engine
  // ---------------------------------------------------------------------------
  beat_count_t                            read_beat_q;
  beat_loc_t                              read_addr;
  logic                                   read_final;
  logic                                   read_want;
  logic                                   read_go;
  logic                                   read_tag_valid_q;
  read_tag_t                              read_tag_q;
  logic                                   decode_valid_q;
  read_tag_t                              decode_tag_q;
  code_t                                  decode_code_q;
  logic        [$clog2(RFifoDepth+1)-1:0] r_count;

  assign read_addr  = beat_loc_t'(beat_addr_t'(ar_head.addr >> BeatOffsetWidth) +
                                   beat_addr_t'(read_beat_q));
  assign read_final = (read_beat_q == ar_head.len);
  assign read_want  = !ar_empty &&
                      ((32'(r_count) + 32'(read_tag_valid_q) + 32'(decode_valid_q)) < RFifoDepth);
  assign ar_pop = read_go && read_final;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_beat_q <= '0;
    end else if (read_go) begin
      read_beat_q <= read_final ? '0 : read_beat_q + beat_count_t'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Bank arbitration
  // ---------------------------------------------------------------------------
  // Both bursts walk the banks in order, so after one lost clock a read and a
  // write fall out of step and proceed together. The loser of a conflict wins
  // the next one.
  logic conflict;
  logic read_first_q;

  assign conflict = read_want && write_want && (read_addr.bank == write_addr.bank);
  assign read_go  = read_want && (!conflict || read_first_q);
  assign write_go = write_want && (!conflict || !read_first_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_first_q <= 1'b0;
    end else if (conflict) begin
      read_first_q <= !read_first_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  code_t [NumBanks-1:0] bank_rd_data;
  bank_t                read_bank_q;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = write_go && (write_addr.bank == bank_t'(bank));
    assign bank_read  = read_go && (read_addr.bank == bank_t'(bank));

    ctm_ram_1rw #(
      .Depth(BankDepth),
      .Width(CodeWidth)
    ) u_ram (
      .clk_i    (clk_i),
      .en_i     (bank_write || bank_read),
      .wr_i     (bank_write),
      .addr_i   (bank_write ? write_addr.row : read_addr.row),
      .wr_data_i(w_head.code),
      .rd_data_o(bank_rd_data[bank])
    );

    `CTM_ASSERT(sram_bank_one_access, !(bank_write && bank_read))
  end

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------
  logic   [AxiDataWidth-1:0] decode_data;
  logic                      decode_single;
  logic                      decode_double;
  axi_r_t                    r_in;
  axi_r_t                    r_head;
  logic                      r_empty;
  logic                      r_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_valid_q <= 1'b0;
      decode_valid_q   <= 1'b0;
    end else begin
      read_tag_valid_q <= read_go;
      decode_valid_q   <= read_tag_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_go) begin
      read_tag_q.id   <= ar_head.id;
      read_tag_q.last <= read_final;
      read_tag_q.node <= node_index_t'(read_addr >> NodeBeatWidth);
      read_bank_q     <= read_addr.bank;
    end
    if (read_tag_valid_q) begin
      decode_tag_q  <= read_tag_q;
      decode_code_q <= bank_rd_data[read_bank_q];
    end
  end

  ctm_secded_dec #(
    .DataWidth(AxiDataWidth)
  ) u_dec (
    .code_i      (decode_code_q),
    .data_o      (decode_data),
    .err_single_o(decode_single),
    .err_double_o(decode_double)
  );

  assign r_in.id   = decode_tag_q.id;
  assign r_in.data = decode_data;
  assign r_in.resp = decode_double ? AxiRespSlverr : AxiRespOkay;
  assign r_in.last = decode_tag_q.last;

  ctm_fifo #(
    .Depth(RFifoDepth),
    .Width($bits(axi_r_t))
  ) u_r_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (decode_valid_q),
    .push_data_i(r_in),
    .full_o     (r_full),
    .pop_i      (r_valid_o && r_ready_i),
    .pop_data_o (r_head),
    .empty_o    (r_empty),
    .count_o    (r_count)
  );

  assign r_valid_o = !r_empty;
  assign r_o       = r_head;

  // ---------------------------------------------------------------------------
  // Error event
  // ---------------------------------------------------------------------------
  // An event found while the previous one still waits is counted as lost
  logic     err_valid_q;
  err_evt_t err_q;
  logic     err_found;

  assign err_found = decode_valid_q && (decode_single || decode_double);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else if (err_found && (!err_valid_q || err_ready_i)) begin
      err_valid_q <= 1'b1;
    end else if (err_ready_i) begin
      err_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_lost_o <= 1'b0;
    end else begin
      err_lost_o <= err_found && err_valid_q && !err_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_found && (!err_valid_q || err_ready_i)) begin
      err_q.code  <= decode_double ? ErrEccDouble : ErrEccSingle;
      err_q.unit  <= UnitSram;
      err_q.queue <= '0;
      err_q.node  <= {chan_t'(Chan), decode_tag_q.node};
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(sram_no_accept_in_reset, !active_q |-> !aw_ready_o && !w_ready_o && !ar_ready_o)
  `CTM_ASSERT(sram_aw_fifo_bound, 32'(aw_count) <= AddrFifoDepth)
  `CTM_ASSERT(sram_w_fifo_bound, 32'(w_count) <= WFifoDepth)
  `CTM_ASSERT(sram_ar_fifo_bound, 32'(ar_count) <= AddrFifoDepth)
  `CTM_ASSERT(sram_b_fifo_bound, 32'(b_count) <= BFifoDepth)
  `CTM_ASSERT(sram_r_room, decode_valid_q |-> !r_full || (r_valid_o && r_ready_i))
  `CTM_ASSERT(sram_w_last, write_go |-> (w_head.last == write_final))
  `CTM_ASSERT(sram_w_strobes, write_go |-> (w_head.strb == '1))
  `CTM_ASSERT(sram_b_hold, b_valid_o && !b_ready_i |=> b_valid_o && $stable(b_o))
  `CTM_ASSERT(sram_r_hold, r_valid_o && !r_ready_i |=> r_valid_o && $stable(r_o))
  `CTM_ASSERT(sram_no_ecc_single_alarm, decode_valid_q && decode_single |-> !decode_double)
  `CTM_COVER(sram_err_lost, err_found && err_valid_q && !err_ready_i)
  `CTM_ASSERT_KNOWN(sram_err_valid_known, err_valid_o)
  `CTM_ASSERT_KNOWN(sram_b_valid_known, b_valid_o)
  `CTM_ASSERT_KNOWN(sram_r_valid_known, r_valid_o)

endmodule
