module gw_nlu_reduce_bank
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_reduce_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // reads at the hold stage
    input logic go,
    input logic group_start,
    input logic read_max,
    input logic read_recip,
    input logic [BANK_AW-1:0] read_addr,

    // group start, clears the flags of its set
    input logic start,
    input logic start_set,

    // maximum writes in flight, with their address compares against stage 1
    input logic max_write_en,
    input logic [BANK_AW-1:0] max_write_addr,
    input logic [ACT_W-1:0] max_write_data,
    input logic max_write_hit,
    input logic max_applied_en,
    input logic [ACT_W-1:0] max_applied_data,
    input logic max_applied_hit,

    // stage 1 results
    output logic [ACT_W-1:0] old_max,
    output logic [RECIP_ENTRY_W-1:0] recip_rdata,

    // reciprocal writes
    input logic recip_we,
    input logic [BANK_AW-1:0] recip_waddr,
    input logic [RECIP_ENTRY_W-1:0] recip_wdata
);

  // stores
  logic [ACT_W-1:0] max_rdata;

  gw_ram_rf #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(ACT_W)
  ) u_max (
      .clk(clk),
      .re(read_max),
      .raddr(read_addr),
      .rdata(max_rdata),
      .we(max_write_en),
      .waddr(max_write_addr),
      .wdata(max_write_data)
  );

  gw_ram_rf #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(RECIP_ENTRY_W)
  ) u_recip (
      .clk(clk),
      .re(read_recip),
      .raddr(read_addr),
      .rdata(recip_rdata),
      .we(recip_we),
      .waddr(recip_waddr),
      .wdata(recip_wdata)
  );

  // maximum written, per set and row
  logic [VSLOT_SETS-1:0][BANK_ROWS-1:0] max_written;
  logic old_written;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      max_written <= '0;
    end else begin
      if (max_write_en) begin
        max_written[max_write_addr[BANK_AW-1]][max_write_addr[ROW_AW-1:0]] <= 1'b1;
      end
      if (start) begin
        max_written[start_set] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      old_written <= group_start ? 1'b0 : max_written[read_addr[BANK_AW-1]][read_addr[ROW_AW-1:0]];
    end
  end

  // the two writes not yet visible to the read are forwarded
  always_comb begin
    if (max_write_en && max_write_hit) begin
      old_max = max_write_data;
    end else if (max_applied_en && max_applied_hit) begin
      old_max = max_applied_data;
    end else if (old_written) begin
      old_max = max_rdata;
    end else begin
      old_max = MAX_EMPTY;
    end
  end

endmodule
