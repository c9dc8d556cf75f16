// Link fault record arbiter
`include "gbf_build.vh"

module gbf_lnk_rec #(
    parameter integer SOURCES = 2
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [           SOURCES-1:0] lnk_req,
    input  wire [SOURCES*`GBF_REC_W-1:0] lnk_req_data,
    output wire [           SOURCES-1:0] lnk_take,
    output reg                           lnk_rec_valid,
    input  wire                          lnk_rec_ready,
    output reg  [        `GBF_REC_W-1:0] lnk_rec_data
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  // Round robin from the source after the last grant
  reg [SOURCES-1:0] lnk_last;
  wire [SOURCES-1:0] lnk_upper = ~((lnk_last << 1) -{{(SOURCES - 1) {1'b0}}, 1'b1});
  wire [SOURCES-1:0] lnk_masked = lnk_req & lnk_upper;
  wire [SOURCES-1:0] lnk_pick = (lnk_masked != {SOURCES{1'b0}}) ? lnk_masked : lnk_req;
  wire [SOURCES-1:0] lnk_grant = lnk_pick & (~lnk_pick + {{(SOURCES - 1) {1'b0}}, 1'b1});
  wire lnk_load = (lnk_req != {SOURCES{1'b0}}) && (!lnk_rec_valid || lnk_rec_ready);

  assign lnk_take = lnk_load ? lnk_grant : {SOURCES{1'b0}};

  // Select the granted record
  reg [GBF_REC_W-1:0] lnk_grant_data;
  integer source;

  always @(*) begin
    lnk_grant_data = {GBF_REC_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      lnk_grant_data = lnk_grant_data |
          (lnk_req_data[source*GBF_REC_W+:GBF_REC_W] & {GBF_REC_W{lnk_grant[source]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_last <= {1'b1, {(SOURCES - 1) {1'b0}}};
      lnk_rec_valid <= 1'b0;
      lnk_rec_data <= {GBF_REC_W{1'b0}};
    end else if (lnk_load) begin
      lnk_last <= lnk_grant;
      lnk_rec_valid <= 1'b1;
      lnk_rec_data <= lnk_grant_data;
    end else if (lnk_rec_ready) begin
      lnk_rec_valid <= 1'b0;
    end
  end

endmodule
