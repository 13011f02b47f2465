typedef struct {
  fsn_dispatch_t quad;
  int lane;
  longint unsigned cycle;
} tb_dispatch_t;

typedef struct {
  fsn_return_t payload;
  longint unsigned due;
} tb_return_t;

// shader cluster: returns on the dispatch lane after 50 to 300 cycles, in any order
class fsn_tb_shader;
  virtual fsn_tb_if vif;
  fsn_tb_knobs knobs;
  fsn_ref_model model;
  tb_dispatch_t dispatches[$];
  tb_return_t pending[LANES][$];
  int lost_percent;
  int lost_count;
  int bogus_returns;
  int bogus_sent;
  longint unsigned dispatched_at[int];
  longint unsigned returned_at[int];
  fsn_tag_t last_tag[int];
  int in_flight;
  bit stop;
  // returns at one quad position held, then given back youngest first
  int reverse_quad_x = -1;
  int reverse_quad_y = -1;
  int reverse_hold = 600;
  int reversed;
  local tb_return_t held[LANES][$];
  local tb_return_t ordered[LANES][$];
  local longint unsigned held_since;
  local bit hold_done;

  function new(virtual fsn_tb_if vif, fsn_tb_knobs knobs);
    this.vif   = vif;
    this.knobs = knobs;
  endfunction

  // keep and depth follow what the block took from the draw packet
  function fsn_return_t payload_of(fsn_dispatch_t d);
    fsn_return_t r = '0;
    logic [31:0] handle[3];
    int id = d.draw_id;
    bit may_discard;
    bit shader_depth;
    foreach (handle[i]) handle[i] = d.handle[i];
    r.tag = d.tag;
    for (int t = 0; t < RTS; t++) begin
      for (int p = 0; p < 4; p++) begin
        for (int c = 0; c < 4; c++) begin
          r.color[t][p][c] = fsn_ref_shader::color(handle, id, d.quad_x, d.quad_y, p, t, c);
        end
      end
    end
    r.keep = 16'hFFFF;
    void'(model.draw_declares(id, may_discard, shader_depth));
    if (may_discard) r.keep = fsn_ref_shader::keep(handle, id, d.quad_x, d.quad_y);
    if (shader_depth && fsn_ref_shader::depth_valid(handle, id, d.quad_x, d.quad_y)) begin
      r.depth_valid = 1;
      for (int p = 0; p < 4; p++) begin
        r.depth[p] = fsn_ref_shader::depth(handle, id, d.quad_x, d.quad_y, p);
      end
    end
    return r;
  endfunction

  function void reset();
    for (int lane = 0; lane < LANES; lane++) begin
      pending[lane].delete();
      held[lane].delete();
      ordered[lane].delete();
    end
    in_flight = 0;
  endfunction

  // A spurious return names a retired tag of this lane with its old
  // generation, so that it can never match a live quad.
  function void send_bogus(int lane, ref bit presenting);
    foreach (returned_at[idx]) begin
      fsn_return_t bogus;
      if (idx % LANES != lane || dispatched_at[idx] > returned_at[idx]) continue;
      if (returned_at[idx] + 2000 > vif.cycle || $urandom_range(0, 99) != 0) continue;
      bogus = payload_of(dispatches[0].quad);
      bogus.tag = last_tag[idx];
      vif.ret[lane] <= bogus;
      vif.ret_valid[lane] <= 1'b1;
      presenting = 1;
      bogus_sent++;
      return;
    end
  endfunction

  task run();
    bit presenting[LANES];
    while (!stop) begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        reset();
        presenting = '{default: 0};
        vif.ret_valid  <= '0;
        vif.disp_ready <= '0;
        continue;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (vif.disp_valid[lane] === 1'b1 && vif.disp_ready[lane] === 1'b1) begin
          tb_dispatch_t d;
          tb_return_t   r;
          d.quad  = vif.disp[lane];
          d.lane  = lane;
          d.cycle = vif.cycle;
          dispatches.push_back(d);
          dispatched_at[d.quad.tag.idx] = vif.cycle;
          last_tag[d.quad.tag.idx] = d.quad.tag;
          if ($urandom_range(0, 99) < lost_percent) begin
            lost_count++;
          end else begin
            r.payload = payload_of(d.quad);
            r.due = vif.cycle + $urandom_range(knobs.shader_latency_min, knobs.shader_latency_max);
            if (!hold_done && int'(d.quad.quad_x) == reverse_quad_x &&
                int'(d.quad.quad_y) == reverse_quad_y) begin
              if (held[lane].size() == 0) held_since = vif.cycle;
              held[lane].push_back(r);
            end else begin
              pending[lane].push_back(r);
            end
            in_flight++;
          end
        end
        // a hold longer than AGE_LIMIT would lose the held quads
        if (held[lane].size() > 0 && vif.cycle >= held_since + reverse_hold) begin
          while (held[lane].size() > 0) ordered[lane].push_back(held[lane].pop_back());
          reversed += ordered[lane].size();
          hold_done = 1;
        end
        if (presenting[lane] && vif.ret_ready[lane] === 1'b1) begin
          presenting[lane] = 0;
          vif.ret_valid[lane] <= 1'b0;
        end
        if (!presenting[lane] && ordered[lane].size() > 0) begin
          tb_return_t r = ordered[lane].pop_front();
          vif.ret[lane] <= r.payload;
          vif.ret_valid[lane] <= 1'b1;
          returned_at[r.payload.tag.idx] = vif.cycle;
          presenting[lane] = 1;
          in_flight--;
        end else if (!presenting[lane] && $urandom_range(0, 99) >= knobs.ret_gap) begin
          int due[$];
          for (int i = 0; i < pending[lane].size(); i++)
          if (pending[lane][i].due <= vif.cycle) due.push_back(i);
          if (due.size() > 0) begin
            int pick = due[$urandom_range(0, due.size()-1)];
            vif.ret[lane] <= pending[lane][pick].payload;
            vif.ret_valid[lane] <= 1'b1;
            returned_at[pending[lane][pick].payload.tag.idx] = vif.cycle;
            pending[lane].delete(pick);
            presenting[lane] = 1;
            in_flight--;
          end else if (bogus_sent < bogus_returns) begin
            send_bogus(lane, presenting[lane]);
          end
        end
        vif.disp_ready[lane] <= $urandom_range(0, 99) >= knobs.disp_stall;
      end
    end
  endtask
endclass
