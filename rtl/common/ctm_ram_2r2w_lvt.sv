// =============================================================================
// ctm_ram_2r2w_lvt.sv : two-read two-write RAM from 1R1W banks
// =============================================================================

`include "ctm_assert.svh"

module ctm_ram_2r2w_lvt #(
  parameter  int unsigned Depth         = 1024,
  parameter  int unsigned Width         = 32,
  parameter  int unsigned InitClocksMax = 4096,
  localparam int unsigned AddrWidth     = $clog2(Depth)
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic init_done_o,

  input  logic [1:0]                wr_en_i,
  input  logic [1:0][AddrWidth-1:0] wr_addr_i,
  input  logic [1:0][    Width-1:0] wr_data_i,
  output logic [1:0]                wr_err_single_o,
  output logic [1:0]                wr_err_double_o,
  output logic [1:0][AddrWidth-1:0] wr_err_addr_o,

  input  logic [1:0]                rd_en_i,
  input  logic [1:0][AddrWidth-1:0] rd_addr_i,
  output logic [1:0]                rd_valid_o,
  output logic [1:0][    Width-1:0] rd_data_o,
  output logic [1:0]                rd_err_single_o,
  output logic [1:0]                rd_err_double_o
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned Ports = 2;
  localparam int unsigned WordWidth = Width + 1;
  localparam int unsigned CodeWidth = WordWidth + ctm_secded_pkg::parity_width(WordWidth) + 1;
  localparam int unsigned TagCodeWidth = 1 + ctm_secded_pkg::parity_width(1) + 1;
  localparam int unsigned Banks = (Depth > InitClocksMax) ? Depth / InitClocksMax : 1;
  localparam int unsigned BankDepth = Depth / Banks;
  localparam int unsigned BankShift = $clog2(Banks);
  localparam int unsigned BankWidth = (Banks > 1) ? BankShift : 1;
  localparam int unsigned IndexWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [Width-1:0] data_t;
  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [TagCodeWidth-1:0] tag_code_t;

  function automatic bank_t bank_of(addr_t addr);
    return BankWidth'(addr & AddrWidth'(Banks - 1));
  endfunction

  function automatic index_t index_of(addr_t addr);
    return IndexWidth'(addr >> BankShift);
  endfunction

  // Each write port keeps one copy per read port plus a tag copy that the
  // other write port reads. The live copy of a word is the XOR of the two
  // stored tags, because port 0 writes the other port's tag and port 1 writes
  // its inverse.

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------
  logic   init_busy_q;
  logic   init_done_q;
  index_t init_index_q;

  ctm_init_sweep #(
    .Rows(BankDepth)
  ) u_init (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .busy_o(init_busy_q),
    .done_o(init_done_q),
    .row_o (init_index_q)
  );

  assign init_done_o = init_done_q;

  // ---------------------------------------------------------------------------
  // Write pipeline
  // ---------------------------------------------------------------------------
  logic      [Ports-1:0] w0_fire;
  logic      [Ports-1:0] w1_valid_q;
  addr_t     [Ports-1:0] w1_addr_q;
  data_t     [Ports-1:0] w1_data_q;
  logic      [Ports-1:0] w2_valid_q;
  addr_t     [Ports-1:0] w2_addr_q;
  data_t     [Ports-1:0] w2_data_q;
  tag_code_t [Ports-1:0] w2_tag_code_q;
  logic      [Ports-1:0] w2_tag;
  code_t     [Ports-1:0] w2_code;
  tag_code_t [Ports-1:0] w2_tag_code_new;
  logic      [Ports-1:0] c1_valid_q;
  addr_t     [Ports-1:0] c1_addr_q;
  logic      [Ports-1:0] c1_tag_q;
  logic      [Ports-1:0] c2_valid_q;
  addr_t     [Ports-1:0] c2_addr_q;
  logic      [Ports-1:0] c2_tag_q;

  tag_code_t [Ports-1:0][Banks-1:0] tag_rd_code;

  // Port 1 wins a same-address write in one clock, so port 0 drops it
  assign w0_fire[0] = wr_en_i[0] && !(wr_en_i[1] && (wr_addr_i[0] == wr_addr_i[1]));
  assign w0_fire[1] = wr_en_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q <= '0;
      w2_valid_q <= '0;
      c1_valid_q <= '0;
      c2_valid_q <= '0;
    end else begin
      w1_valid_q <= w0_fire;
      w2_valid_q <= w1_valid_q;
      c1_valid_q <= w2_valid_q;
      c2_valid_q <= c1_valid_q;
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_wr
    logic other_tag_raw;
    logic other_tag;
    logic tag_single;
    logic tag_double;
    logic tag_data;

    always_ff @(posedge clk_i) begin
      w1_addr_q[port]     <= wr_addr_i[port];
      w1_data_q[port]     <= wr_data_i[port];
      w2_addr_q[port]     <= w1_addr_q[port];
      w2_data_q[port]     <= w1_data_q[port];
      w2_tag_code_q[port] <= tag_rd_code[Ports-1-port][bank_of(w1_addr_q[port])];
      c1_addr_q[port]     <= w2_addr_q[port];
      c1_tag_q[port]      <= w2_tag[port];
      c2_addr_q[port]     <= c1_addr_q[port];
      c2_tag_q[port]      <= c1_tag_q[port];
    end

    // Tag of the other port, with its last two commits forwarded because the
    // tag read at issue could not see them
    ctm_secded_dec #(
      .DataWidth(1)
    ) u_tag_dec (
      .code_i      (w2_tag_code_q[port]),
      .data_o      (tag_data),
      .err_single_o(tag_single),
      .err_double_o(tag_double)
    );

    assign other_tag_raw = tag_data;

    always_comb begin
      if (c1_valid_q[Ports-1-port] && (c1_addr_q[Ports-1-port] == w2_addr_q[port])) begin
        other_tag = c1_tag_q[Ports-1-port];
      end else if (c2_valid_q[Ports-1-port] && (c2_addr_q[Ports-1-port] == w2_addr_q[port])) begin
        other_tag = c2_tag_q[Ports-1-port];
      end else begin
        other_tag = other_tag_raw;
      end
    end

    assign w2_tag[port] = (port == 0) ? other_tag : !other_tag;

    ctm_secded_enc #(
      .DataWidth(WordWidth)
    ) u_word_enc (
      .data_i({w2_tag[port], w2_data_q[port]}),
      .code_o(w2_code[port])
    );

    ctm_secded_enc #(
      .DataWidth(1)
    ) u_tag_enc (
      .data_i(w2_tag[port]),
      .code_o(w2_tag_code_new[port])
    );

    assign wr_err_single_o[port] = w2_valid_q[port] && tag_single;
    assign wr_err_double_o[port] = w2_valid_q[port] && tag_double;
    assign wr_err_addr_o[port]   = w2_addr_q[port];
  end

  // ---------------------------------------------------------------------------
  // Storage banks
  // ---------------------------------------------------------------------------
  code_t [Ports-1:0][Ports-1:0][Banks-1:0] data_rd_code;
  bank_t [Ports-1:0]                       w0_bank;
  bank_t [Ports-1:0]                       w2_bank;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      w0_bank[port] = bank_of(wr_addr_i[port]);
      w2_bank[port] = bank_of(w2_addr_q[port]);
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    for (genvar wport = 0; wport < Ports; wport++) begin : g_wport
      logic   wr_en;
      index_t wr_index;
      code_t  wr_code;
      logic   tag_rd_en;

      assign wr_en    = init_busy_q || (w2_valid_q[wport] && (w2_bank[wport] == bank_t'(bank)));
      assign wr_index = init_busy_q ? init_index_q : index_of(w2_addr_q[wport]);
      assign wr_code  = init_busy_q ? '0 : w2_code[wport];

      for (genvar rport = 0; rport < Ports; rport++) begin : g_rport
        logic rd_en;

        assign rd_en = rd_en_i[rport] && (bank_of(rd_addr_i[rport]) == bank_t'(bank));

        ctm_ram_1r1w #(
          .Depth(BankDepth),
          .Width(CodeWidth)
        ) u_data (
          .clk_i    (clk_i),
          .wr_en_i  (wr_en),
          .wr_addr_i(wr_index),
          .wr_data_i(wr_code),
          .rd_en_i  (rd_en),
          .rd_addr_i(index_of(rd_addr_i[rport])),
          .rd_data_o(data_rd_code[wport][rport][bank])
        );
      end

      // Tag copy of this port, read by the other write port
      assign tag_rd_en = w0_fire[Ports-1-wport] && (w0_bank[Ports-1-wport] == bank_t'(bank));

      ctm_ram_1r1w #(
        .Depth(BankDepth),
        .Width(TagCodeWidth)
      ) u_tag (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_index),
        .wr_data_i(init_busy_q ? '0 : w2_tag_code_new[wport]),
        .rd_en_i  (tag_rd_en),
        .rd_addr_i(index_of(wr_addr_i[Ports-1-wport])),
        .rd_data_o(tag_rd_code[wport][bank])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------
  logic [Ports-1:0] r1_valid_q;
  logic [Ports-1:0] r2_valid_q;
  logic [Ports-1:0] r3_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= '0;
      r2_valid_q <= '0;
      r3_valid_q <= '0;
    end else begin
      r1_valid_q <= rd_en_i;
      r2_valid_q <= r1_valid_q;
      r3_valid_q <= r2_valid_q;
    end
  end

  assign rd_valid_o = r3_valid_q;

  for (genvar rport = 0; rport < Ports; rport++) begin : g_rd
    logic                             byp_hit;
    data_t                            byp_data;
    bank_t                            r1_bank_q;
    logic                             r1_hit_q;
    data_t                            r1_data_q;
    logic                             r2_hit_q;
    data_t                            r2_data_q;
    code_t [Ports-1:0]                r2_code_q;
    logic  [Ports-1:0][WordWidth-1:0] word;
    logic  [Ports-1:0]                single;
    logic  [Ports-1:0]                double;
    logic                             live;
    data_t                            sel_data;
    logic                             sel_single;
    logic                             sel_double;

    // Writes not yet in the banks, newest first
    always_comb begin
      byp_hit  = 1'b0;
      byp_data = w1_data_q[1];
      if (w1_valid_q[1] && (w1_addr_q[1] == rd_addr_i[rport])) begin
        byp_hit  = 1'b1;
        byp_data = w1_data_q[1];
      end else if (w1_valid_q[0] && (w1_addr_q[0] == rd_addr_i[rport])) begin
        byp_hit  = 1'b1;
        byp_data = w1_data_q[0];
      end else if (w2_valid_q[1] && (w2_addr_q[1] == rd_addr_i[rport])) begin
        byp_hit  = 1'b1;
        byp_data = w2_data_q[1];
      end else if (w2_valid_q[0] && (w2_addr_q[0] == rd_addr_i[rport])) begin
        byp_hit  = 1'b1;
        byp_data = w2_data_q[0];
      end
    end

    always_ff @(posedge clk_i) begin
      r1_bank_q <= bank_of(rd_addr_i[rport]);
      r1_hit_q  <= byp_hit;
      r1_data_q <= byp_data;
      r2_hit_q  <= r1_hit_q;
      r2_data_q <= r1_data_q;
      for (int unsigned wport = 0; wport < Ports; wport++) begin
        r2_code_q[wport] <= data_rd_code[wport][rport][r1_bank_q];
      end
    end

    // Decode both copies so that a flipped tag bit cannot pick the stale one
    for (genvar wport = 0; wport < Ports; wport++) begin : g_dec
      ctm_secded_dec #(
        .DataWidth(WordWidth)
      ) u_dec (
        .code_i      (r2_code_q[wport]),
        .data_o      (word[wport]),
        .err_single_o(single[wport]),
        .err_double_o(double[wport])
      );
    end

    assign live       = word[0][Width] ^ word[1][Width];
    assign sel_data   = live ? word[1][Width-1:0] : word[0][Width-1:0];
    assign sel_double = |double;
    assign sel_single = (|single) && !sel_double;

    always_ff @(posedge clk_i) begin
      rd_data_o[rport]       <= r2_hit_q ? r2_data_q : sel_data;
      rd_err_single_o[rport] <= r2_valid_q[rport] && !r2_hit_q && sel_single;
      rd_err_double_o[rport] <= r2_valid_q[rport] && !r2_hit_q && sel_double;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(lvt_no_write_in_init, init_busy_q |-> (wr_en_i == '0))
  `CTM_ASSERT(lvt_no_read_in_init, init_busy_q |-> (rd_en_i == '0))
  `CTM_ASSERT(lvt_init_once, init_done_q |-> !init_busy_q)
  `CTM_ASSERT_KNOWN(lvt_wr_en_known, wr_en_i)
  `CTM_ASSERT_KNOWN(lvt_rd_en_known, rd_en_i)
  `CTM_ASSERT(lvt_depth_pow2, (Depth & (Depth - 1)) == 0)

endmodule
