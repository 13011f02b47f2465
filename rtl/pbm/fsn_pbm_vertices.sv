module fsn_pbm_vertices
  import fsn_pkg::*;
#(
    localparam int unsigned VertexWidth = PB_VERTEX_W
) (
    // slot, draw, facing and the clipped flag are taken by the manager itself
    // verilator lint_off UNUSEDSIGNAL
    input fsn_tri_t triangle_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [2:0][VertexWidth-1:0] ahead_i,
    output logic [2:0][VertexWidth-1:0] vertex_o,
    output logic plain_o,
    output logic [2:0][2:0] same_o
);

  localparam logic [31:0] FloatOne = 32'h3f80_0000;

  typedef logic [VertexWidth-1:0] vertex_t;

  logic [2:0][2:0] same_position;
  logic [2:0][2:0] same_bary;

  // vertex records
  function automatic vertex_t vertex_record(fsn_snap_vertex_t vertex, logic [31:0] handle,
                                            logic bary);
    vertex_t record;
    record = '0;
    record[23:0] = vertex.x;
    record[47:24] = vertex.y;
    record[79:48] = vertex.z;
    record[111:80] = vertex.inv_w;
    record[143:112] = handle;
    if (bary) begin
      record[175:144] = vertex.bary[0];
      record[207:176] = vertex.bary[1];
    end
    return record;
  endfunction

  assign plain_o = (triangle_i.vertex[0].bary[0] == '0) && (triangle_i.vertex[0].bary[1] == '0) &&
      (triangle_i.vertex[1].bary[0] == FloatOne) && (triangle_i.vertex[1].bary[1] == '0) &&
      (triangle_i.vertex[2].bary[0] == '0) && (triangle_i.vertex[2].bary[1] == FloatOne);

  for (genvar k = 0; k < 3; k++) begin : g_vertex
    assign vertex_o[k] = vertex_record(triangle_i.vertex[k], triangle_i.handle[k], !plain_o);
  end

  // a vertex is the same when every stored field is, barycentrics only where they are stored
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      for (int m = 0; m < 3; m++) begin
        same_position[k][m] = (vertex_o[k][143:0] == ahead_i[m][143:0]);
        same_bary[k][m] = (vertex_o[k][207:144] == ahead_i[m][207:144]);
        same_o[k][m] = same_position[k][m] && (plain_o || same_bary[k][m]);
      end
    end
  end

endmodule
