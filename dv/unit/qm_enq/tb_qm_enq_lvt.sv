// =============================================================================
// tb_qm_enq_lvt.sv : random check of the two-read two-write RAM
// =============================================================================

module tb_qm_enq_lvt #(
  parameter int unsigned Depth  = 64,
  parameter int unsigned Width  = 20,
  parameter int unsigned Cycles = 20000
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic done_o,
  output int   errors_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned Latency   = 3;

  logic                      init_done;
  logic [1:0]                wr_en;
  logic [1:0][AddrWidth-1:0] wr_addr;
  logic [1:0][Width-1:0]     wr_data;
  logic [1:0]                rd_en;
  logic [1:0][AddrWidth-1:0] rd_addr;
  logic [1:0]                rd_valid;
  logic [1:0][Width-1:0]     rd_data;
  logic [1:0]                rd_single;
  logic [1:0]                rd_double;
  logic [1:0]                wr_single;
  logic [1:0]                wr_double;
  logic [1:0][AddrWidth-1:0] wr_err_addr;

  // Small sweep limit so that the bank split is exercised
  ctm_ram_2r2w_lvt #(
    .Depth         (Depth),
    .Width         (Width),
    .InitClocksMax (16)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .init_done_o     (init_done),
    .wr_en_i         (wr_en),
    .wr_addr_i       (wr_addr),
    .wr_data_i       (wr_data),
    .wr_err_single_o (wr_single),
    .wr_err_double_o (wr_double),
    .wr_err_addr_o   (wr_err_addr),
    .rd_en_i         (rd_en),
    .rd_addr_i       (rd_addr),
    .rd_valid_o      (rd_valid),
    .rd_data_o       (rd_data),
    .rd_err_single_o (rd_single),
    .rd_err_double_o (rd_double)
  );

  // Model: a read sees every write of earlier clocks, port 1 newer
  logic [Width-1:0] model [Depth];
  logic [Width-1:0] expect_q [$];
  int               reads;

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    reads    = 0;
    wr_en    = '0;
    rd_en    = '0;
    wr_addr  = '0;
    wr_data  = '0;
    rd_addr  = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      model[index] = '0;
    end
    wait (rst_ni);
    wait (init_done);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      for (int port = 0; port < 2; port++) begin
        wr_en[port]   = ($urandom_range(0, 3) != 0);
        wr_addr[port] = AddrWidth'($urandom_range(0, 7) == 0 ? 5 : $urandom_range(0, Depth - 1));
        wr_data[port] = Width'($urandom);
        rd_en[port]   = ($urandom_range(0, 3) != 0);
        rd_addr[port] = AddrWidth'($urandom_range(0, 7) == 0 ? 5 : $urandom_range(0, Depth - 1));
      end
      for (int port = 0; port < 2; port++) begin
        if (rd_en[port]) begin
          expect_q.push_back(model[rd_addr[port]]);
        end
      end
      for (int port = 0; port < 2; port++) begin
        if (wr_en[port]) begin
          model[wr_addr[port]] = wr_data[port];
        end
      end
    end
    @(negedge clk_i);
    wr_en = '0;
    rd_en = '0;
    repeat (Latency + 2) @(negedge clk_i);
    if (expect_q.size() != 0) begin
      $display("lvt: %0d reads never returned", expect_q.size());
      errors_o++;
    end
    if (reads < Cycles) begin
      $display("lvt: only %0d reads checked", reads);
      errors_o++;
    end
    $display("lvt: %0d reads checked", reads);
    done_o = 1'b1;
  end

  always @(posedge clk_i) begin
    for (int port = 0; port < 2; port++) begin
      if (rst_ni && rd_valid[port]) begin
        reads++;
        if (expect_q.size() == 0) begin
          errors_o++;
        end else if (rd_data[port] !== expect_q[0] || rd_single[port] || rd_double[port]) begin
          if (errors_o < 5) begin
            $display("lvt: read %0d port %0d got %h expected %h", reads, port, rd_data[port],
                     expect_q[0]);
          end
          errors_o++;
          void'(expect_q.pop_front());
        end else begin
          void'(expect_q.pop_front());
        end
      end
      if (rst_ni && (wr_single[port] || wr_double[port])) begin
        errors_o++;
      end
    end
  end

endmodule
