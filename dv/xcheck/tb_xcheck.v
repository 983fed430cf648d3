// X-start check of emp_top under Icarus Verilog
`timescale 1ns / 1ps

module tb_xcheck;

    localparam MEM_LINES = 1024;
    localparam LINE_SHIFT = 6;
    localparam AR_DEPTH = 16;
    localparam AW_DEPTH = 16;
    localparam W_DEPTH = 64;
    localparam B_DEPTH = 16;
    localparam MAX_OPS = 256;
    localparam WATCHDOG = 2000;
    localparam MAX_ERRORS = 100;

    localparam OP_END = 4'd0;
    localparam OP_WRITE = 4'd1;
    localparam OP_READ = 4'd2;
    localparam OP_WAIT_IRQ = 4'd3;

    reg          clk;
    reg          rst_n;
    reg          apb_psel;
    reg          apb_penable;
    reg          apb_pwrite;
    reg  [ 15:0] apb_paddr;
    reg  [ 31:0] apb_pwdata;
    reg  [  3:0] apb_pstrb;
    reg  [  2:0] apb_pprot;
    wire [ 31:0] apb_prdata;
    wire         apb_pready;
    wire         apb_pslverr;
    wire [  5:0] axi_arid;
    wire [ 47:0] axi_araddr;
    wire [  7:0] axi_arlen;
    wire [  2:0] axi_arsize;
    wire [  1:0] axi_arburst;
    wire         axi_arlock;
    wire [  3:0] axi_arcache;
    wire [  2:0] axi_arprot;
    wire         axi_arvalid;
    wire         axi_arready;
    reg  [  5:0] axi_rid;
    reg  [511:0] axi_rdata;
    reg  [  1:0] axi_rresp;
    reg          axi_rlast;
    reg          axi_rvalid;
    wire         axi_rready;
    wire [  5:0] axi_awid;
    wire [ 47:0] axi_awaddr;
    wire [  7:0] axi_awlen;
    wire [  2:0] axi_awsize;
    wire [  1:0] axi_awburst;
    wire         axi_awlock;
    wire [  3:0] axi_awcache;
    wire [  2:0] axi_awprot;
    wire         axi_awvalid;
    wire         axi_awready;
    wire [511:0] axi_wdata;
    wire [ 63:0] axi_wstrb;
    wire         axi_wlast;
    wire         axi_wvalid;
    wire         axi_wready;
    reg  [  5:0] axi_bid;
    reg  [  1:0] axi_bresp;
    reg          axi_bvalid;
    wire         axi_bready;
    wire [ 15:0] irq;

    emp_top dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .apb_psel   (apb_psel),
        .apb_penable(apb_penable),
        .apb_pwrite (apb_pwrite),
        .apb_paddr  (apb_paddr),
        .apb_pwdata (apb_pwdata),
        .apb_pstrb  (apb_pstrb),
        .apb_pprot  (apb_pprot),
        .apb_prdata (apb_prdata),
        .apb_pready (apb_pready),
        .apb_pslverr(apb_pslverr),
        .axi_arid   (axi_arid),
        .axi_araddr (axi_araddr),
        .axi_arlen  (axi_arlen),
        .axi_arsize (axi_arsize),
        .axi_arburst(axi_arburst),
        .axi_arlock (axi_arlock),
        .axi_arcache(axi_arcache),
        .axi_arprot (axi_arprot),
        .axi_arvalid(axi_arvalid),
        .axi_arready(axi_arready),
        .axi_rid    (axi_rid),
        .axi_rdata  (axi_rdata),
        .axi_rresp  (axi_rresp),
        .axi_rlast  (axi_rlast),
        .axi_rvalid (axi_rvalid),
        .axi_rready (axi_rready),
        .axi_awid   (axi_awid),
        .axi_awaddr (axi_awaddr),
        .axi_awlen  (axi_awlen),
        .axi_awsize (axi_awsize),
        .axi_awburst(axi_awburst),
        .axi_awlock (axi_awlock),
        .axi_awcache(axi_awcache),
        .axi_awprot (axi_awprot),
        .axi_awvalid(axi_awvalid),
        .axi_awready(axi_awready),
        .axi_wdata  (axi_wdata),
        .axi_wstrb  (axi_wstrb),
        .axi_wlast  (axi_wlast),
        .axi_wvalid (axi_wvalid),
        .axi_wready (axi_wready),
        .axi_bid    (axi_bid),
        .axi_bresp  (axi_bresp),
        .axi_bvalid (axi_bvalid),
        .axi_bready (axi_bready),
        .irq        (irq)
    );

    integer errors;
    integer cycle;

    initial begin
        clk = 1'b0;
        forever #5 clk = !clk;
    end

    always @(posedge clk) begin
        cycle <= cycle + 1;
    end

    // A run full of X is slow, so it stops after MAX_ERRORS
    task count_error;
        begin
            errors = errors + 1;
            if (errors >= MAX_ERRORS) begin
                $display("TEST FAILED: %0d errors, stopped", errors);
                $finish;
            end
        end
    endtask

    task fail;
        input [8*64-1:0] what;
        begin
            if (errors < 20) begin
                $display("FAIL cycle %0d: %0s", cycle, what);
            end
            count_error;
        end
    endtask

    // ------------------------------------------------------------------
    // Memory

    reg  [511:0] mem[0:MEM_LINES-1];
    reg  [511:0] expect_mem[0:MEM_LINES-1];
    reg  [ 31:0] ops[0:2*MAX_OPS-1];

    // A short LFSR spaces out the memory's handshakes
    reg  [ 15:0] lfsr;
    wire         stall = lfsr[0] && lfsr[3];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lfsr <= 16'hACE1;
        end else begin
            lfsr <= {lfsr[0] ^ lfsr[2] ^ lfsr[3] ^ lfsr[5], lfsr[15:1]};
        end
    end

    // Read bursts answered in order, one beat a cycle. A beat on offer stays
    // until it is taken, so the stall only delays the next one.
    reg  [47:0] ar_addr [0:AR_DEPTH-1];
    reg  [ 7:0] ar_len  [0:AR_DEPTH-1];
    reg  [ 5:0] ar_id   [0:AR_DEPTH-1];
    reg  [ 4:0] ar_count;
    reg  [ 3:0] ar_head;
    reg  [ 3:0] ar_tail;
    reg  [ 7:0] r_beat;
    reg         r_hold;
    wire [47:0] r_line = (ar_addr[ar_head] >> LINE_SHIFT) + r_beat;

    assign axi_arready = rst_n && (ar_count < AR_DEPTH) && !stall;

    always @(*) begin
        axi_rvalid = rst_n && (ar_count != 0) && (!stall || r_hold);
        axi_rid    = ar_id[ar_head];
        axi_rlast  = r_beat == ar_len[ar_head];
        axi_rresp  = 2'd0;
        axi_rdata  = (r_line < MEM_LINES) ? mem[r_line] : {512{1'bx}};
    end

    wire ar_take = axi_arvalid && axi_arready;
    wire r_take  = axi_rvalid && axi_rready;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ar_count <= 0;
            ar_head  <= 0;
            ar_tail  <= 0;
            r_beat   <= 0;
            r_hold   <= 1'b0;
        end else begin
            if (ar_take) begin
                ar_addr[ar_tail] <= axi_araddr;
                ar_len[ar_tail]  <= axi_arlen;
                ar_id[ar_tail]   <= axi_arid;
                ar_tail          <= ar_tail + 1'b1;
            end
            if (r_take) begin
                if (r_line >= MEM_LINES) begin
                    fail("read outside the modelled memory");
                end
                if (axi_rlast) begin
                    ar_head <= ar_head + 1'b1;
                    r_beat  <= 0;
                end else begin
                    r_beat <= r_beat + 1'b1;
                end
            end
            r_hold   <= axi_rvalid && !axi_rready;
            ar_count <= ar_count + ar_take - (r_take && axi_rlast);
        end
    end

    // Write bursts, data taken ahead of its address
    reg [47:0]  aw_addr [0:AW_DEPTH-1];
    reg [ 5:0]  aw_id   [0:AW_DEPTH-1];
    reg [ 4:0]  aw_count;
    reg [ 3:0]  aw_head;
    reg [ 3:0]  aw_tail;
    reg [511:0] w_data  [0:W_DEPTH-1];
    reg [ 63:0] w_strb  [0:W_DEPTH-1];
    reg         w_last  [0:W_DEPTH-1];
    reg [ 6:0]  w_count;
    reg [ 5:0]  w_head;
    reg [ 5:0]  w_tail;
    reg [ 7:0]  w_beat;
    reg [ 5:0]  b_id    [0:B_DEPTH-1];
    reg [ 4:0]  b_count;
    reg [ 3:0]  b_head;
    reg [ 3:0]  b_tail;
    reg         b_hold;
    integer     byte_index;
    integer     write_line;

    assign axi_awready = rst_n && (aw_count < AW_DEPTH) && !stall;
    assign axi_wready  = rst_n && (w_count < W_DEPTH);

    wire aw_take = axi_awvalid && axi_awready;
    wire w_take  = axi_wvalid && axi_wready;
    wire b_take  = axi_bvalid && axi_bready;
    wire apply   = (aw_count != 0) && (w_count != 0) && (b_count < B_DEPTH);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            aw_count   <= 0;
            aw_head    <= 0;
            aw_tail    <= 0;
            w_count    <= 0;
            w_head     <= 0;
            w_tail     <= 0;
            w_beat     <= 0;
            b_count    <= 0;
            b_head     <= 0;
            b_tail     <= 0;
            b_hold     <= 1'b0;
        end else begin
            if (aw_take) begin
                aw_addr[aw_tail] <= axi_awaddr;
                aw_id[aw_tail]   <= axi_awid;
                aw_tail          <= aw_tail + 1'b1;
            end
            if (w_take) begin
                w_data[w_tail] <= axi_wdata;
                w_strb[w_tail] <= axi_wstrb;
                w_last[w_tail] <= axi_wlast;
                w_tail         <= w_tail + 1'b1;
            end

            // One beat into memory per cycle
            if (apply) begin
                write_line = (aw_addr[aw_head] >> LINE_SHIFT) + w_beat;
                if (write_line < MEM_LINES) begin
                    for (byte_index = 0; byte_index < 64; byte_index = byte_index + 1) begin
                        if (w_strb[w_head][byte_index]) begin
                            mem[write_line][8*byte_index+:8] <= w_data[w_head][8*byte_index+:8];
                        end
                    end
                end else begin
                    fail("write outside the modelled memory");
                end
                w_head <= w_head + 1'b1;
                if (w_last[w_head]) begin
                    w_beat         <= 0;
                    aw_head        <= aw_head + 1'b1;
                    b_id[b_tail]   <= aw_id[aw_head];
                    b_tail         <= b_tail + 1'b1;
                end else begin
                    w_beat <= w_beat + 1'b1;
                end
            end
            aw_count <= aw_count + aw_take - (apply && w_last[w_head]);
            w_count  <= w_count + w_take - apply;

            // Responses in order
            if (b_take) begin
                b_head <= b_head + 1'b1;
            end
            b_hold  <= axi_bvalid && !axi_bready;
            b_count <= b_count + (apply && w_last[w_head]) - b_take;
        end
    end

    always @(*) begin
        axi_bvalid = rst_n && (b_count != 0) && (!stall || b_hold);
        axi_bid    = b_id[b_head];
        axi_bresp  = 2'd0;
    end

    // ------------------------------------------------------------------
    // Known values at the ports

    wire [22:0] control_out = {apb_pready, axi_arvalid, axi_rready, axi_awvalid, axi_wvalid, axi_bready, irq};
    wire [1:0] apb_response = {apb_pslverr, ^apb_prdata};
    wire [75:0] ar_payload = {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arlock, axi_arcache,
                              axi_arprot};
    wire [75:0] aw_payload = {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awlock, axi_awcache,
                              axi_awprot};
    wire [25:0] axi_fixed_out = {axi_arsize, axi_arburst, axi_arlock, axi_arcache, axi_arprot, axi_awsize,
                                 axi_awburst, axi_awlock, axi_awcache, axi_awprot};
    reg         strobed_x;

    // Control outputs every cycle from the first edge, reset included
    always @(posedge clk) begin
        if (^{control_out, axi_fixed_out} === 1'bx) begin
            fail("control output unknown");
            $display("  pready %b arvalid %b rready %b awvalid %b wvalid %b bready %b irq %h fixed %h", apb_pready,
                     axi_arvalid, axi_rready, axi_awvalid, axi_wvalid, axi_bready, irq, axi_fixed_out);
        end
        if (apb_psel && apb_penable && apb_pready && (^apb_response === 1'bx)) begin
            fail("APB response unknown");
        end
        if (axi_arvalid && (^ar_payload === 1'bx)) begin
            fail("read address payload unknown");
        end
        if (axi_awvalid && (^aw_payload === 1'bx)) begin
            fail("write address payload unknown");
        end
        if (axi_wvalid) begin
            strobed_x = (^{axi_wstrb, axi_wlast} === 1'bx);
            for (byte_index = 0; byte_index < 64; byte_index = byte_index + 1) begin
                if (axi_wstrb[byte_index] && (^axi_wdata[8*byte_index+:8] === 1'bx)) begin
                    strobed_x = 1'b1;
                end
            end
            if (strobed_x) begin
                fail("write data unknown under its strobes");
            end
        end
    end

    // Nothing is offered or accepted in reset. The units stay in reset for
    // two edges after rst_n rises, so the synchronizer output counts too.
    integer reset_cycles;

    always @(posedge clk) begin
        if (!rst_n || !dut.rst_sync_n) begin
            reset_cycles = reset_cycles + 1;
            if ({apb_pready, axi_rready, axi_bready} !== 3'b000) begin
                fail("ready asserted in reset");
                $display("  pready %b rready %b bready %b", apb_pready, axi_rready, axi_bready);
            end
            if ({axi_arvalid, axi_awvalid, axi_wvalid} !== 3'b000) begin
                fail("valid asserted in reset");
            end
        end
    end

    // Data outputs must be known once reset is over
    task check_data_outputs;
        begin
            if (^apb_prdata === 1'bx) begin
                fail("apb_prdata unknown after reset");
            end
            if (^{axi_arid, axi_araddr, axi_arlen} === 1'bx) begin
                fail("AR payload unknown after reset");
            end
            if (^{axi_awid, axi_awaddr, axi_awlen} === 1'bx) begin
                fail("AW payload unknown after reset");
            end
            if (^{axi_wdata, axi_wstrb, axi_wlast} === 1'bx) begin
                fail("W payload unknown after reset");
            end
        end
    endtask

`ifndef EMP_GATE_LEVEL
    // Flops with a reset, listed from the elaborated design at build time.
    // A netlist has no such names, so the gate-level run checks the ports only.
    integer flop_errors;

    task check_flop;
        input [8*96-1:0] name;
        input value;
        begin
            if (value === 1'bx) begin
                flop_errors = flop_errors + 1;
                if (flop_errors <= 40) begin
                    $display("FAIL cycle %0d: reset flop unknown: %0s", cycle, name);
                end
                count_error;
            end
        end
    endtask

    task check_reset_flops;
        begin
`include "reset_flops.vh"
        end
    endtask

    // Every reset flop on every edge, in reset and after it. An X that leaks
    // in can wash out again within a cycle or two, so one look is not enough.
    initial begin
        flop_errors = 0;
    end

    always @(posedge clk) begin
        #1;
        check_reset_flops;
    end
`endif

    // ------------------------------------------------------------------
    // APB

    task apb_access;
        input write;
        input [15:0] addr;
        input [31:0] data;
        output [31:0] rdata;
        output slverr;
        begin
            apb_psel    <= 1'b1;
            apb_penable <= 1'b0;
            apb_pwrite  <= write;
            apb_paddr   <= addr;
            apb_pwdata  <= data;
            apb_pstrb   <= 4'hF;
            apb_pprot   <= 3'b001;
            @(posedge clk);
            apb_penable <= 1'b1;
            @(posedge clk);
            while (apb_pready !== 1'b1) begin
                @(posedge clk);
            end
            rdata = apb_prdata;
            slverr = apb_pslverr;
            apb_psel    <= 1'b0;
            apb_penable <= 1'b0;
        end
    endtask

    // ------------------------------------------------------------------
    // Sequence

    integer     op_index;
    integer     line_index;
    reg         done;
    reg  [ 3:0] op_code;
    reg         op_flag;
    reg  [15:0] op_addr;
    reg  [31:0] op_data;
    reg  [31:0] read_data;
    reg         read_slverr;

    initial begin
        errors       = 0;
        reset_cycles = 0;
        cycle        = 0;
        rst_n        = 1'b0;
        apb_psel     = 1'b0;
        apb_penable  = 1'b0;
        apb_pwrite   = 1'b0;
        apb_paddr    = 16'd0;
        apb_pwdata   = 32'd0;
        apb_pstrb    = 4'd0;
        apb_pprot    = 3'd0;
        $readmemh("mem_init.hex", mem);
        $readmemh("mem_expect.hex", expect_mem);
        $readmemh("ops.hex", ops);
    end

    // Reset with the clock running
    initial begin
        repeat (8) @(posedge clk);
        #1;
        rst_n = 1'b1;
        repeat (8) @(posedge clk);
        #1;
        check_data_outputs;
        $display("reset ends at cycle 8, %0d cycles in reset, %0d errors at cycle %0d", reset_cycles, errors, cycle);
    end

    // Watchdog for every wait below
    always @(posedge clk) begin
        if (cycle == WATCHDOG) begin
            fail("watchdog, the run did not finish");
            $display("TEST FAILED: %0d errors", errors);
            $finish;
        end
    end

    // The first access is started in reset and must wait for it to end
    initial begin
        repeat (3) @(posedge clk);

        // Register accesses and the job
        done = 1'b0;
        for (op_index = 0; (op_index < MAX_OPS) && !done; op_index = op_index + 1) begin
            op_code = ops[2*op_index][31:28];
            op_flag = ops[2*op_index][24];
            op_addr = ops[2*op_index][15:0];
            op_data = ops[2*op_index+1];
            case (op_code)
                OP_WRITE: begin
                    apb_access(1'b1, op_addr, op_data, read_data, read_slverr);
                    if (read_slverr !== op_flag) begin
                        fail("PSLVERR differs from the model");
                        $display("  write %h data %h: pslverr %b, expected %b", op_addr, op_data, read_slverr,
                                 op_flag);
                    end
                end
                OP_READ: begin
                    apb_access(1'b0, op_addr, 32'd0, read_data, read_slverr);
                    if ((read_data !== op_data) || (read_slverr !== 1'b0)) begin
                        fail("read data differs from the model");
                        $display("  read %h: %h pslverr %b, expected %h", op_addr, read_data, read_slverr, op_data);
                    end
                end
                OP_WAIT_IRQ: begin
                    while (irq[0] !== 1'b1) begin
                        @(posedge clk);
                    end
                    $display("completion interrupt at cycle %0d", cycle);
                    repeat (20) @(posedge clk);
                end
                default: done = 1'b1;
            endcase
        end

        // Memory as the model leaves it
        for (line_index = 0; line_index < MEM_LINES; line_index = line_index + 1) begin
            if (mem[line_index] !== expect_mem[line_index]) begin
                fail("memory differs from the model");
                $display("  line %h\n  got    %h\n  expect %h", line_index * 64, mem[line_index],
                         expect_mem[line_index]);
            end
        end

        if (errors == 0) begin
            $display("TEST PASSED");
        end else begin
            $display("TEST FAILED: %0d errors", errors);
        end
        $finish;
    end

endmodule
