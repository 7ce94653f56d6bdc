// =============================================================================
// gate_loop.v : behavioral stand-in for ctm_top_d to check tb_gate
// =============================================================================

// Stores each packet whole in one memory channel, reads it back and sends it
// on the egress pipe of its queue's port, one packet at a time. Registers are
// plain storage apart from Id, Status, Commit and FreeNodes.
module ctm_top_d (
  input  wire                clk_i,
  input  wire                rst_ni,
  output reg                 partner_rst_no,
  input  wire [1:0]          s_axis_tvalid_i,
  output wire [1:0]          s_axis_tready_o,
  input  wire [2047:0]       s_axis_tdata_i,
  input  wire [255:0]        s_axis_tkeep_i,
  input  wire [1:0]          s_axis_tlast_i,
  input  wire [27:0]         s_axis_tuser_i,
  output reg  [1:0]          m_axis_tvalid_o,
  input  wire [1:0]          m_axis_tready_i,
  output reg  [2047:0]       m_axis_tdata_o,
  output reg  [255:0]        m_axis_tkeep_o,
  output reg  [1:0]          m_axis_tlast_o,
  output reg  [3:0]          m_axis_tdest_o,
  output reg  [23:0]         m_axis_tuser_o,
  input  wire [3:0]          port_credit_i,
  output reg  [15:0]         m_axi_awvalid_o,
  input  wire [15:0]         m_axi_awready_i,
  output wire [127:0]        m_axi_awid_o,
  output wire [335:0]        m_axi_awaddr_o,
  output wire [127:0]        m_axi_awlen_o,
  output wire [47:0]         m_axi_awsize_o,
  output wire [31:0]         m_axi_awburst_o,
  output reg  [15:0]         m_axi_wvalid_o,
  input  wire [15:0]         m_axi_wready_i,
  output wire [4095:0]       m_axi_wdata_o,
  output wire [511:0]        m_axi_wstrb_o,
  output wire [15:0]         m_axi_wlast_o,
  input  wire [15:0]         m_axi_bvalid_i,
  output reg  [15:0]         m_axi_bready_o,
  input  wire [127:0]        m_axi_bid_i,
  input  wire [31:0]         m_axi_bresp_i,
  output reg  [15:0]         m_axi_arvalid_o,
  input  wire [15:0]         m_axi_arready_i,
  output wire [127:0]        m_axi_arid_o,
  output wire [335:0]        m_axi_araddr_o,
  output wire [127:0]        m_axi_arlen_o,
  output wire [47:0]         m_axi_arsize_o,
  output wire [31:0]         m_axi_arburst_o,
  input  wire [15:0]         m_axi_rvalid_i,
  output reg  [15:0]         m_axi_rready_o,
  input  wire [127:0]        m_axi_rid_i,
  input  wire [4095:0]       m_axi_rdata_i,
  input  wire [31:0]         m_axi_rresp_i,
  input  wire [15:0]         m_axi_rlast_i,
  output wire [31:0]         pfc_xoff_o,
  input  wire [31:0]         pfc_pause_i,
  input  wire                psel_i,
  input  wire                penable_i,
  input  wire                pwrite_i,
  input  wire [11:0]         paddr_i,
  input  wire [31:0]         pwdata_i,
  output reg  [31:0]         prdata_o,
  output reg                 pready_o,
  output wire                pslverr_o,
  output wire                irq_o
);

  localparam integer MaxLines = 96;
  localparam integer Idle     = 0;
  localparam integer Write    = 1;
  localparam integer Response = 2;
  localparam integer Read     = 3;
  localparam integer Send     = 4;

  // ---------------------------------------------------------------------------
  // Reset and registers
  // ---------------------------------------------------------------------------
  reg [7:0]  init_count;
  reg [31:0] regs [0:1023];
  reg [31:0] active [0:1023];
  reg        pending;
  integer    r;

  assign pfc_xoff_o = 32'd0;
  assign pslverr_o  = 1'b0;
  assign irq_o      = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count     <= 8'd0;
      partner_rst_no <= 1'b0;
      pready_o       <= 1'b0;
      prdata_o       <= 32'd0;
      pending        <= 1'b0;
      for (r = 0; r < 1024; r = r + 1) begin
        regs[r]   <= 32'd0;
        active[r] <= 32'd0;
      end
    end else begin
      if (init_count != 8'd200) init_count <= init_count + 1;
      partner_rst_no <= init_count == 8'd200;
      pready_o       <= psel_i && penable_i && !pready_o;
      if (psel_i && penable_i && !pready_o) begin
        if (pwrite_i && paddr_i == 12'h00C) begin
          if (pwdata_i[0]) begin
            for (r = 0; r < 1024; r = r + 1) active[r] <= regs[r];
            pending <= 1'b0;
          end
        end else if (pwrite_i) begin
          regs[paddr_i[11:2]] <= pwdata_i;
          pending <= 1'b1;
        end
        case (paddr_i)
          12'h000: prdata_o <= 32'h4354_4D01;
          12'h008: prdata_o <= 32'd1;
          12'h00C: prdata_o <= {30'd0, pending, 1'b0};
          12'h034: prdata_o <= 32'd16384;
          default: prdata_o <= regs[paddr_i[11:2]];
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ingress buffers, one packet per pipe
  // ---------------------------------------------------------------------------
  reg [1023:0] in_line [0:1][0:MaxLines-1];
  reg [127:0]  in_keep [0:1];
  reg [6:0]    in_count [0:1];
  reg [9:0]    in_queue [0:1];
  reg [1:0]    in_full;

  assign s_axis_tready_o = {partner_rst_no && !in_full[1], partner_rst_no && !in_full[0]};

  // ---------------------------------------------------------------------------
  // Mover, one packet at a time through channel (packet number % 16)
  // ---------------------------------------------------------------------------
  integer      state;
  integer      pipe;
  reg [1:0]    out_port;
  reg [9:0]    queue;
  reg [1023:0] line [0:MaxLines-1];
  reg [127:0]  last_keep;
  integer      lines;
  integer      beat;
  reg [3:0]    chan;
  reg [20:0]   base;
  reg [15:0]   packets;
  reg [255:0]  wbeat;
  reg          wlast;

  assign m_axi_awid_o    = {16{8'd1}};
  assign m_axi_awaddr_o  = {16{base}};
  assign m_axi_awlen_o   = {16{8'(4 * lines - 1)}};
  assign m_axi_awsize_o  = {16{3'd5}};
  assign m_axi_awburst_o = {16{2'b01}};
  assign m_axi_wdata_o   = {16{wbeat}};
  assign m_axi_wstrb_o   = {16{32'hFFFF_FFFF}};
  assign m_axi_wlast_o   = {16{wlast}};
  assign m_axi_arid_o    = {16{8'd2}};
  assign m_axi_araddr_o  = {16{base}};
  assign m_axi_arlen_o   = {16{8'(4 * lines - 1)}};
  assign m_axi_arsize_o  = {16{3'd5}};
  assign m_axi_arburst_o = {16{2'b01}};

  always @(*) begin
    wbeat = line[beat / 4][256*(beat%4)+:256];
    wlast = beat == 4 * lines - 1;
  end

  always @(posedge clk_i or negedge rst_ni) begin : mover
    integer p;
    if (!rst_ni) begin
      state           <= Idle;
      in_full         <= 2'b00;
      in_count[0]     <= 7'd0;
      in_count[1]     <= 7'd0;
      packets         <= 16'd0;
      beat            <= 0;
      lines           <= 1;
      base            <= 21'd0;
      chan            <= 4'd0;
      m_axi_awvalid_o <= 16'd0;
      m_axi_wvalid_o  <= 16'd0;
      m_axi_bready_o  <= 16'd0;
      m_axi_arvalid_o <= 16'd0;
      m_axi_rready_o  <= 16'd0;
      m_axis_tvalid_o <= 2'b00;
      m_axis_tlast_o  <= 2'b00;
    end else begin
      // Ingress beats
      for (p = 0; p < 2; p = p + 1) begin
        if (s_axis_tvalid_i[p] && s_axis_tready_o[p]) begin
          in_line[p][in_count[p]] <= s_axis_tdata_i[1024*p+:1024];
          in_keep[p]              <= s_axis_tkeep_i[128*p+:128];
          in_queue[p]             <= s_axis_tuser_i[14*p+:10];
          in_count[p]             <= in_count[p] + 1;
          if (s_axis_tlast_i[p]) in_full[p] <= 1'b1;
        end
      end

      case (state)
        Idle: begin
          if (in_full != 2'b00) begin
            pipe = in_full[0] ? 0 : 1;
            for (p = 0; p < MaxLines; p = p + 1) line[p] <= in_line[pipe][p];
            lines     <= in_count[pipe];
            last_keep <= in_keep[pipe];
            queue     <= in_queue[pipe];
            out_port  <= in_queue[pipe][9:8];
            in_full[pipe]  <= 1'b0;
            in_count[pipe] <= 7'd0;
            chan      <= packets[3:0];
            base      <= {packets[8:4], 16'd0};
            packets   <= packets + 1;
            beat      <= 0;
            m_axi_awvalid_o[packets[3:0]] <= 1'b1;
            state     <= Write;
          end
        end
        Write: begin
          if (m_axi_awvalid_o[chan] && m_axi_awready_i[chan]) m_axi_awvalid_o[chan] <= 1'b0;
          if (!m_axi_wvalid_o[chan]) begin
            m_axi_wvalid_o[chan] <= 1'b1;
          end else if (m_axi_wready_i[chan]) begin
            beat <= beat + 1;
            if (wlast) begin
              m_axi_wvalid_o[chan] <= 1'b0;
              m_axi_bready_o[chan] <= 1'b1;
              state <= Response;
            end
          end
        end
        Response: begin
          if (m_axi_bvalid_i[chan]) begin
            m_axi_bready_o[chan]  <= 1'b0;
            m_axi_arvalid_o[chan] <= 1'b1;
            beat  <= 0;
            state <= Read;
          end
        end
        Read: begin
          if (m_axi_arvalid_o[chan] && m_axi_arready_i[chan]) begin
            m_axi_arvalid_o[chan] <= 1'b0;
            m_axi_rready_o[chan]  <= 1'b1;
          end
          if (m_axi_rvalid_i[chan] && m_axi_rready_o[chan]) begin
            line[beat/4][256*(beat%4)+:256] <= m_axi_rdata_i[256*chan+:256];
            beat <= beat + 1;
            if (m_axi_rlast_i[chan]) begin
              m_axi_rready_o[chan] <= 1'b0;
              beat  <= 0;
              state <= Send;
            end
          end
        end
        default: begin
          if (!m_axis_tvalid_o[out_port[1]] ||
              m_axis_tready_i[out_port[1]]) begin
            if (m_axis_tvalid_o[out_port[1]] && m_axis_tlast_o[out_port[1]]) begin
              m_axis_tvalid_o[out_port[1]] <= 1'b0;
              m_axis_tlast_o[out_port[1]]  <= 1'b0;
              state <= Idle;
            end else begin
              m_axis_tvalid_o[out_port[1]]                <= 1'b1;
              m_axis_tdata_o[1024*out_port[1]+:1024]      <= line[beat/4];
              m_axis_tkeep_o[128*out_port[1]+:128]        <=
                  (beat / 4 == lines - 1) ? last_keep : {128{1'b1}};
              m_axis_tlast_o[out_port[1]]                 <= beat / 4 == lines - 1;
              m_axis_tdest_o[2*out_port[1]+:2]            <= out_port;
              m_axis_tuser_o[12*out_port[1]+:12]          <= {2'b00, queue};
              beat <= beat + 4;
            end
          end
        end
      endcase
    end
  end

endmodule
