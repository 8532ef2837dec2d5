// =============================================================================
// qld_gate_tb.sv : reset from X on the synthesized netlist
// =============================================================================

`timescale 1ns / 1ps

module qld_gate_tb
  import qld_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 4,
    parameter int unsigned RUN_CYCLES = 2000
);

  localparam time PERIOD = 10ns;
  localparam logic [APB_DW-1:0] ID_VALUE = 32'h514C_4401;
  localparam int unsigned APB_WAIT_LIMIT = 16;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'bx;

  logic                                   psel = 1'b0;
  logic                                   penable = 1'b0;
  logic                                   pwrite = 1'b0;
  logic        [              APB_AW-1:0] paddr = '0;
  logic        [              APB_DW-1:0] pwdata = '0;
  logic        [                     3:0] pstrb = '0;
  logic        [                     2:0] pprot = '0;
  logic                                   pready;
  logic        [              APB_DW-1:0] prdata;
  logic                                   pslverr;

  logic                                   desc_valid = 1'b0;
  logic                                   desc_ready;
  logic        [     $bits(desc_t) - 1:0] desc = '0;
  logic        [          NUM_QUEUES-1:0] desc_full;

  logic                                   sreq_valid;
  logic                                   sreq_ready = 1'b1;
  logic        [$bits(sense_req_t) - 1:0] sreq;

  logic                                   s_tvalid = 1'b0;
  logic                                   s_tready;
  logic        [              AXIS_W-1:0] s_tdata = '0;
  logic        [ $bits(sense_user_t)-1:0] s_tuser = '0;
  logic                                   s_tlast = 1'b0;

  logic                                   m_tvalid;
  logic                                   m_tready = 1'b1;
  logic        [              AXIS_W-1:0] m_tdata;
  logic        [ $bits(out_user_t) - 1:0] m_tuser;
  logic                                   m_tlast;

  logic                                   irq;

  int unsigned                            errors = 0;
  bit                                     checking = 1'b0;

  always #(PERIOD / 2) clk = ~clk;

  // Netlist, ports flattened to vectors
  qld_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .desc_valid_i   (desc_valid),
      .desc_ready_o   (desc_ready),
      .desc_i         (desc),
      .desc_full_o    (desc_full),
      .sreq_valid_o   (sreq_valid),
      .sreq_ready_i   (sreq_ready),
      .sreq_o         (sreq),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tready_o(s_tready),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tuser_i (s_tuser),
      .s_axis_tlast_i (s_tlast),
      .m_axis_tvalid_o(m_tvalid),
      .m_axis_tready_i(m_tready),
      .m_axis_tdata_o (m_tdata),
      .m_axis_tuser_o (m_tuser),
      .m_axis_tlast_o (m_tlast),
      .irq_o          (irq)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  task automatic check_known(string name, logic [AXIS_W-1:0] value, int unsigned width);
    for (int unsigned bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        if (errors < 20) begin
          $display("%0t ns: %s bit %0d unknown", $time / 1ns, name, bit_index);
        end
        errors++;
        return;
      end
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      check_known("pready_o", AXIS_W'(pready), 1);
      check_known("pslverr_o", AXIS_W'(pslverr), 1);
      check_known("desc_ready_o", AXIS_W'(desc_ready), 1);
      check_known("desc_full_o", AXIS_W'(desc_full), NUM_QUEUES);
      check_known("sreq_valid_o", AXIS_W'(sreq_valid), 1);
      check_known("s_axis_tready_o", AXIS_W'(s_tready), 1);
      check_known("m_axis_tvalid_o", AXIS_W'(m_tvalid), 1);
      check_known("irq_o", AXIS_W'(irq), 1);
      if (sreq_valid === 1'b1) begin
        check_known("sreq_o", AXIS_W'(sreq), $bits(sense_req_t));
      end
      if (m_tvalid === 1'b1) begin
        check_known("m_axis_tuser_o", AXIS_W'(m_tuser), $bits(out_user_t));
        check_known("m_axis_tlast_o", AXIS_W'(m_tlast), 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic apb_read(input logic [APB_AW-1:0] address, output logic [APB_DW-1:0] data);
    @(posedge clk);
    psel  <= 1'b1;
    paddr <= address;
    @(posedge clk);
    penable <= 1'b1;
    for (int unsigned wait_cycles = 0; wait_cycles < APB_WAIT_LIMIT; wait_cycles++) begin
      @(negedge clk);
      if (pready === 1'b1) begin
        break;
      end
    end
    if (pready !== 1'b1) begin
      $display("APB read of %h got no pready", address);
      errors++;
    end
    data = prdata;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  initial begin
    logic [APB_DW-1:0] id;

    // Unknown reset, then held low
    repeat (2) @(posedge clk);
    #(PERIOD / 4) rst_n = 1'b0;
    repeat (8) @(posedge clk);

    #(PERIOD / 4) rst_n = 1'b1;
    checking = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);

    // One register read after the idle run
    apb_read(16'h0000, id);
    if (id !== ID_VALUE) begin
      $display("ID reads %h, expected %h", id, ID_VALUE);
      errors++;
    end
    repeat (4) @(posedge clk);

    if (errors != 0) begin
      $display("FAIL: %0d unknown or wrong values after reset", errors);
      $fatal(1);
    end
    $display("PASS: control outputs known for %0d cycles after reset", RUN_CYCLES);
    $finish;
  end

endmodule
