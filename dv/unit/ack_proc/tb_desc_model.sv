// =============================================================================
// tb_desc_model.sv : behavioural descriptor store read port
// =============================================================================

module tb_desc_model #(
    parameter int unsigned WIDTH     = 32,
    parameter int unsigned READY_PCT = 70
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             rd_valid_i,
    output logic             rd_ready_o,
    input  logic [     11:0] rd_desc_i,
    output logic             rsp_valid_o,
    output logic [WIDTH-1:0] rsp_data_o
);

  // The testbench owns the contents; reads answer in order after one to
  // three cycles, sampled when the answer leaves
  logic [WIDTH-1:0] mem[4096];

  typedef struct {
    longint due;
    int     desc;
  } pending_t;

  pending_t pendq[$];
  longint cycle;
  longint last_due;

  always @(posedge clk_i or negedge rst_ni) begin
    pending_t p;
    if (!rst_ni) begin
      rd_ready_o  <= 1'b0;
      rsp_valid_o <= 1'b0;
      pendq.delete();
      cycle <= 0;
      last_due = 0;
    end else begin
      cycle <= cycle + 1;
      if (rd_valid_i && rd_ready_o) begin
        p.desc = int'(rd_desc_i);
        p.due  = cycle + longint'($urandom_range(1, 3));
        if (p.due <= last_due) p.due = last_due + 1;
        last_due = p.due;
        pendq.push_back(p);
      end
      rsp_valid_o <= 1'b0;
      if ((pendq.size() != 0) && (pendq[0].due <= cycle + 1)) begin
        p = pendq.pop_front();
        rsp_valid_o <= 1'b1;
        rsp_data_o  <= mem[p.desc];
      end
      rd_ready_o <= ($urandom_range(0, 99) < READY_PCT);
    end
  end

endmodule
