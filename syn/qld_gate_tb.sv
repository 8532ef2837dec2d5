// =============================================================================
// qld_gate_tb.sv : reset from X and model-checked jobs on the netlist
// =============================================================================

`timescale 1ns / 1ps

module qld_gate_tb
  import qld_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 4,
    parameter int unsigned RUN_CYCLES = 2000,
    parameter int unsigned JOB_CYCLES = 20000,
    parameter int unsigned MAX_WRITES = 2048,
    parameter int unsigned MAX_JOBS   = 16,
    parameter int unsigned MAX_SENSE  = 4096,
    parameter int unsigned MAX_EXPECT = 2048
);

  localparam time PERIOD = 10ns;
  localparam logic [APB_DW-1:0] ID_VALUE = 32'h514C_4401;
  localparam int unsigned APB_WAIT_LIMIT = 16;
  localparam int unsigned DESC_WAIT_LIMIT = 64;
  localparam int unsigned DRAIN_CYCLES = 64;
  localparam int unsigned USER_W = $bits(out_user_t);
  localparam int unsigned JOB_ENTRY_W = 72;

  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'bx;

  logic                                       psel = 1'b0;
  logic                                       penable = 1'b0;
  logic                                       pwrite = 1'b0;
  logic            [              APB_AW-1:0] paddr = '0;
  logic            [              APB_DW-1:0] pwdata = '0;
  logic            [                     3:0] pstrb = 4'hF;
  logic            [                     2:0] pprot = '0;
  logic                                       pready;
  logic            [              APB_DW-1:0] prdata;
  logic                                       pslverr;

  logic                                       desc_valid = 1'b0;
  logic                                       desc_ready;
  logic            [     $bits(desc_t) - 1:0] desc = '0;
  logic            [          NUM_QUEUES-1:0] desc_full;

  logic                                       sreq_valid;
  logic                                       sreq_ready = 1'b1;
  logic            [$bits(sense_req_t) - 1:0] sreq;

  logic                                       s_tvalid = 1'b0;
  logic                                       s_tready;
  logic            [              AXIS_W-1:0] s_tdata = '0;
  logic            [ $bits(sense_user_t)-1:0] s_tuser = '0;
  logic                                       s_tlast = 1'b0;

  logic                                       m_tvalid;
  logic                                       m_tready = 1'b1;
  logic            [              AXIS_W-1:0] m_tdata;
  logic            [ $bits(out_user_t) - 1:0] m_tuser;
  logic                                       m_tlast;

  logic                                       irq;

  int unsigned                                errors = 0;
  bit                                         checking = 1'b0;
  bit                                         running = 1'b0;
  longint unsigned                            cycle = 0;

  always #(PERIOD / 2) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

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
  // Job vectors
  // ---------------------------------------------------------------------------
  // Written by qld_ref vectors from the C++ model. A job entry holds the
  // latency flag in bit 64, then the first sense beat, the sense beat count,
  // the first expected beat and the expected beat count, 16 bits each.
  logic [             31:0] counts     [         3];
  logic [APB_AW+APB_DW-1:0] apb_writes [MAX_WRITES];
  logic [$bits(desc_t)-1:0] descs      [  MAX_JOBS];
  logic [  JOB_ENTRY_W-1:0] jobs       [  MAX_JOBS];
  logic [       AXIS_W-1:0] sense_beats[ MAX_SENSE];
  logic [       USER_W-1:0] expect_user[MAX_EXPECT];
  logic [       AXIS_W-1:0] expect_data[MAX_EXPECT];

  // Icarus cannot select a member of an unpacked array of structs
  function automatic int unsigned sense_first(int j);
    return jobs[j][63:48];
  endfunction

  function automatic int unsigned sense_count(int j);
    return jobs[j][47:32];
  endfunction

  function automatic int unsigned expect_first(int j);
    return jobs[j][31:16];
  endfunction

  function automatic int unsigned expect_count(int j);
    return jobs[j][15:0];
  endfunction

  function automatic bit latency(int j);
    return jobs[j][64];
  endfunction

  int unsigned write_count = 0;
  int unsigned job_count = 0;
  int unsigned code_cols = 0;

  task automatic read_vectors(string folder);
    string names[7];
    int    file;

    names = '{"counts", "apb", "desc", "jobs", "sense", "expect_user", "expect_data"};
    foreach (names[i]) begin
      file = $fopen({folder, "/", names[i], ".hex"}, "r");
      if (file == 0) begin
        $display("FAIL: vector file %s/%s.hex not found", folder, names[i]);
        $fatal(1);
      end
      $fclose(file);
    end

    $readmemh({folder, "/counts.hex"}, counts);
    write_count = counts[0];
    job_count   = counts[1];
    code_cols   = counts[2];
    if ($isunknown(
            {counts[0], counts[1], counts[2]}
        ) || write_count > MAX_WRITES || job_count == 0 || job_count > MAX_JOBS) begin
      $display("FAIL: vector counts unreadable or above the testbench limits");
      $fatal(1);
    end

    $readmemh({folder, "/apb.hex"}, apb_writes, 0, write_count - 1);
    $readmemh({folder, "/desc.hex"}, descs, 0, job_count - 1);
    $readmemh({folder, "/jobs.hex"}, jobs, 0, job_count - 1);
    if (sense_first(
            job_count - 1
        ) + sense_count(
            job_count - 1
        ) > MAX_SENSE || expect_first(
            job_count - 1
        ) + expect_count(
            job_count - 1
        ) > MAX_EXPECT) begin
      $display("FAIL: vector beats above the testbench limits");
      $fatal(1);
    end
    $readmemh({folder, "/sense.hex"}, sense_beats, 0, sense_first(job_count - 1) + sense_count(
                job_count - 1) - 1);
    $readmemh({folder, "/expect_user.hex"}, expect_user, 0, expect_first(job_count - 1
                ) + expect_count(job_count - 1) - 1);
    $readmemh({folder, "/expect_data.hex"}, expect_data, 0, expect_first(job_count - 1
                ) + expect_count(job_count - 1) - 1);
  endtask

  function automatic int find_job(logic [JOB_W-1:0] job);
    desc_t entry;
    for (int j = 0; j < job_count; j++) begin
      entry = descs[j];
      if (entry.job === job) begin
        return j;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Sense requests
  // ---------------------------------------------------------------------------
  bit          requested         [MAX_JOBS];
  tag_t        request_tag       [MAX_JOBS];
  int unsigned request_order     [MAX_JOBS];
  int unsigned request_count = 0;

  always @(negedge clk) begin
    sense_req_t request;
    desc_t      entry;
    int         j;

    if (running && sreq_valid === 1'b1 && sreq_ready === 1'b1) begin
      request = sreq;
      j = find_job(request.job);
      if (j < 0 || requested[j]) begin
        $display("%0t ns: sense request for job %h not expected", $time / 1ns, request.job);
        errors++;
      end else begin
        entry = descs[j];
        if (request.cols !== COL_W'(code_cols) || request.planes_m1 !== PLANE_W'(entry.sense) ||
            request.queue !== entry.queue || request.latency !== latency(
                j
            )) begin
          $display(
              "%0t ns: sense request %h for job %h, expected cols %0d, planes_m1 %0d, queue %0d",
              $time / 1ns, sreq, request.job, code_cols, entry.sense, entry.queue);
          errors++;
        end
        requested[j] = 1'b1;
        request_tag[j] = request.tag;
        request_order[request_count++] = j;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sense source
  // ---------------------------------------------------------------------------
  // Segments of 16 beats, and a plane's last beat ends a segment. A pending
  // latency-class load goes first at every segment boundary.
  int unsigned sent              [MAX_JOBS];
  int          load = -1;
  int unsigned segment_beats = 0;
  bit          sense_fire = 1'b0;
  int unsigned loads_done = 0;

  always @(negedge clk) sense_fire = s_tvalid === 1'b1 && s_tready === 1'b1;

  function automatic int next_load();
    int choice = -1;
    int j;
    for (int i = 0; i < request_count; i++) begin
      j = request_order[i];
      if (sent[j] < sense_count(j)) begin
        if (latency(j)) begin
          return j;
        end
        if (choice < 0) begin
          choice = j;
        end
      end
    end
    return choice;
  endfunction

  always @(posedge clk) begin
    sense_user_t user;
    desc_t       entry;
    int unsigned beat;

    if (running) begin
      if (sense_fire) begin
        sent[load]++;
        segment_beats++;
        if (s_tlast) begin
          segment_beats = 0;
          if (sent[load] == sense_count(load)) begin
            loads_done++;
          end
          load = -1;
        end
      end

      if (load < 0) begin
        load = next_load();
      end

      if (load >= 0) begin
        entry      = descs[load];
        beat       = sent[load] % code_cols;
        user.job   = entry.job;
        user.tag   = request_tag[load];
        user.plane = PLANE_W'(sent[load] / code_cols);
        user.beat  = COL_W'(beat);
        s_tvalid <= 1'b1;
        s_tdata  <= sense_beats[sense_first(load)+sent[load]];
        s_tuser  <= user;
        s_tlast  <= segment_beats == SEG_BEATS - 1 || beat == code_cols - 1;
      end else begin
        s_tvalid <= 1'b0;
        s_tdata  <= '0;
        s_tuser  <= '0;
        s_tlast  <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  // Every beat is compared with the model's beat of its job. Packets of one
  // queue leave in submission order, and a segment holds one job.
  int unsigned                   received           [MAX_JOBS];
  int                            segment_job = -1;
  int unsigned                   segment_length = 0;
  int unsigned                   output_beats = 0;
  int unsigned                   jobs_done = 0;
  bit                            held = 1'b0;
  logic        [AXIS_W+USER_W:0] held_beat;

  always @(negedge clk) begin
    out_user_t user;
    desc_t     entry;
    desc_t     other;
    int        j;
    int        index;

    if (running && m_tvalid === 1'b1) begin
      if (held && held_beat !== {m_tlast, m_tuser, m_tdata}) begin
        $display("%0t ns: output beat changed while held", $time / 1ns);
        errors++;
      end
      held      = m_tready !== 1'b1;
      held_beat = {m_tlast, m_tuser, m_tdata};
    end else if (running && held) begin
      $display("%0t ns: output valid dropped while held", $time / 1ns);
      errors++;
      held = 1'b0;
    end

    if (running && m_tvalid === 1'b1 && m_tready === 1'b1) begin
      user = m_tuser;
      j = find_job(user.job);
      output_beats++;
      if (j < 0 || received[j] >= expect_count(j)) begin
        $display("%0t ns: output beat %h not expected", $time / 1ns, m_tuser);
        errors++;
      end else begin
        entry = descs[j];
        if (segment_job >= 0 && segment_job != j) begin
          other = descs[segment_job];
          $display("%0t ns: job %h inside a segment of job %h", $time / 1ns, user.job, other.job);
          errors++;
        end
        if (received[j] == 0) begin
          for (int k = 0; k < j; k++) begin
            other = descs[k];
            if (other.queue == entry.queue && received[k] != expect_count(k)) begin
              $display("%0t ns: job %h of queue %0d ahead of job %h", $time / 1ns, user.job,
                       entry.queue, other.job);
              errors++;
            end
          end
        end

        index = expect_first(j) + received[j];
        if (m_tuser !== expect_user[index] || m_tdata !== expect_data[index]) begin
          $display("%0t ns: job %h beat %0d\n  seen     %h %h\n  expected %h %h", $time / 1ns,
                   user.job, received[j], m_tuser, m_tdata, expect_user[index], expect_data[index]);
          errors++;
        end
        received[j]++;
        if (received[j] == expect_count(j)) begin
          jobs_done++;
          if (m_tlast !== 1'b1) begin
            $display("%0t ns: status beat of job %h does not end a segment", $time / 1ns, user.job);
            errors++;
          end
        end

        segment_length++;
        if (segment_length > SEG_BEATS) begin
          $display("%0t ns: output segment of job %h past %0d beats", $time / 1ns, user.job,
                   SEG_BEATS);
          errors++;
        end
        segment_job = j;
        if (m_tlast === 1'b1) begin
          segment_job    = -1;
          segment_length = 0;
        end
      end
    end
  end

  // Output held low one cycle in five
  always @(posedge clk) begin
    if (running) begin
      m_tready <= cycle % 5 != 4;
    end
  end

  // ---------------------------------------------------------------------------
  // Job run
  // ---------------------------------------------------------------------------
  task automatic run_jobs();
    desc_t                        entry;
    logic            [APB_DW-1:0] value;
    int unsigned                  wait_cycles;
    longint unsigned              start;

    for (int unsigned w = 0; w < write_count; w++) begin
      apb_write(apb_writes[w][APB_AW+APB_DW-1:APB_DW], apb_writes[w][APB_DW-1:0]);
    end
    running = 1'b1;
    start   = cycle;

    // Descriptors in order
    for (int j = 0; j < job_count; j++) begin
      @(posedge clk);
      desc_valid <= 1'b1;
      desc       <= descs[j];
      for (wait_cycles = 0; wait_cycles < DESC_WAIT_LIMIT; wait_cycles++) begin
        @(negedge clk);
        if (desc_ready === 1'b1) begin
          break;
        end
        @(posedge clk);
      end
      if (wait_cycles == DESC_WAIT_LIMIT) begin
        entry = descs[j];
        $display("descriptor of job %h not accepted", entry.job);
        errors++;
      end
    end
    @(posedge clk);
    desc_valid <= 1'b0;
    desc       <= '0;

    // Every packet, then a quiet output
    while (jobs_done < job_count && cycle - start < JOB_CYCLES) begin
      @(posedge clk);
    end
    if (jobs_done < job_count) begin
      $display("FAIL: %0d of %0d jobs complete after %0d cycles", jobs_done, job_count, JOB_CYCLES);
      errors++;
    end else begin
      $display("%0d jobs complete in %0d cycles, %0d output beats", job_count, cycle - start,
               output_beats);
    end
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (loads_done != job_count) begin
      $display("%0d of %0d loads sent", loads_done, job_count);
      errors++;
    end

    // Contexts free and no error recorded
    apb_read(16'h0008, value);
    if (value !== '0) begin
      $display("CTX_BUSY reads %h after the last packet, expected 0", value);
      errors++;
    end
    apb_read(16'h0010, value);
    if (value !== '0) begin
      $display("ERR_STATUS reads %h, expected 0", value);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic apb_access(input logic write, input logic [APB_AW-1:0] address,
                            input logic [APB_DW-1:0] wdata, output logic [APB_DW-1:0] rdata);
    string access;

    access = write ? $sformatf("APB write of %h to %h", wdata, address) :
        $sformatf("APB read of %h", address);
    @(posedge clk);
    psel   <= 1'b1;
    pwrite <= write;
    paddr  <= address;
    pwdata <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    for (int unsigned wait_cycles = 0; wait_cycles < APB_WAIT_LIMIT; wait_cycles++) begin
      @(negedge clk);
      if (pready === 1'b1) begin
        break;
      end
    end
    if (pready !== 1'b1) begin
      $display("%s got no pready", access);
      errors++;
    end
    rdata = prdata;
    if (pslverr !== 1'b0) begin
      $display("%s got PSLVERR", access);
      errors++;
    end
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  task automatic apb_read(input logic [APB_AW-1:0] address, output logic [APB_DW-1:0] data);
    apb_access(1'b0, address, '0, data);
  endtask

  task automatic apb_write(input logic [APB_AW-1:0] address, input logic [APB_DW-1:0] data);
    logic [APB_DW-1:0] unused;

    apb_access(1'b1, address, data, unused);
  endtask

  initial begin
    logic        [APB_DW-1:0] id;
    string                    folder;
    bit                       top_test;
    int unsigned              idle_cycles;

    idle_cycles = RUN_CYCLES;
    void'($value$plusargs("idle_cycles=%d", idle_cycles));
    top_test = $value$plusargs("vectors=%s", folder);
    if (top_test) begin
      read_vectors(folder);
    end

    // Unknown reset, then held low
    repeat (2) @(posedge clk);
    #(PERIOD / 4) rst_n = 1'b0;
    repeat (8) @(posedge clk);

    #(PERIOD / 4) rst_n = 1'b1;
    checking = 1'b1;
    repeat (idle_cycles) @(posedge clk);

    // One register read after the idle run
    apb_read(16'h0000, id);
    if (id !== ID_VALUE) begin
      $display("ID reads %h, expected %h", id, ID_VALUE);
      errors++;
    end
    repeat (4) @(posedge clk);

    if (top_test) begin
      run_jobs();
    end

    if (errors != 0) begin
      $display("FAIL: %0d unknown or wrong values", errors);
      $fatal(1);
    end
    if (top_test) begin
      $display("PASS: %0d jobs match the model, control outputs known from reset", job_count);
    end else begin
      $display("PASS: control outputs known for %0d cycles after reset", idle_cycles);
    end
    $finish;
  end

endmodule
