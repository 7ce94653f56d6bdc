// =============================================================================
// ctm_qm_deq_ram.sv : per-queue RAM in two banks with clear sweep
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_deq_ram #(
  parameter  int unsigned Depth     = 8192,
  parameter  int unsigned Width     = 32,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [    Width-1:0] init_data_i,
  output logic                 init_done_o,
  input  logic                 wr_en_i,
  input  logic [AddrWidth-1:0] wr_addr_i,
  input  logic [    Width-1:0] wr_data_i,
  input  logic                 rd_en_i,
  input  logic [AddrWidth-1:0] rd_addr_i,
  output logic [    Width-1:0] rd_data_o
);

  // Two banks by the low address bit, so the clear sweep takes Depth / 2 clocks
  localparam int unsigned Banks = 2;
  localparam int unsigned BankDepth = Depth / Banks;
  localparam int unsigned RowWidth = AddrWidth - 1;

  typedef logic [RowWidth-1:0] row_t;

  // ---------------------------------------------------------------------------
  // Clear sweep
  // ---------------------------------------------------------------------------
  row_t init_row_q;
  logic init_busy_q;

  ctm_init_sweep #(
    .Rows(BankDepth)
  ) u_init (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .busy_o(init_busy_q),
    .done_o(init_done_o),
    .row_o (init_row_q)
  );

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic             rd_bank_q;
  logic [Width-1:0] bank_data [Banks];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic             bank_wr;
    row_t             bank_wr_row;
    logic [Width-1:0] bank_wr_data;

    assign bank_wr      = init_busy_q || (wr_en_i && (wr_addr_i[0] == bank[0]));
    assign bank_wr_row  = init_busy_q ? init_row_q : wr_addr_i[AddrWidth-1:1];
    assign bank_wr_data = init_busy_q ? init_data_i : wr_data_i;

    ctm_ram_1r1w #(
      .Depth(BankDepth),
      .Width(Width)
    ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (bank_wr),
      .wr_addr_i(bank_wr_row),
      .wr_data_i(bank_wr_data),
      .rd_en_i  (rd_en_i && (rd_addr_i[0] == bank[0])),
      .rd_addr_i(rd_addr_i[AddrWidth-1:1]),
      .rd_data_o(bank_data[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
    end else if (rd_en_i) begin
      rd_bank_q <= rd_addr_i[0];
    end
  end

  assign rd_data_o = bank_data[rd_bank_q];

  `CTM_ASSERT(ram_no_access_during_clear, init_busy_q |-> !(wr_en_i || rd_en_i))

endmodule
