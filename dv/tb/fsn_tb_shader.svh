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
  // the return ports are left to the test
  bit paused;
  // disp_ready held low on every lane while set
  bit hold_dispatch;
  // returns that a test places on a lane ahead of the model's own, and the cycles they were taken
  fsn_return_t injected[LANES][$];
  longint unsigned injected_taken[$];

  // latency from a generator of its own when seeded, so that the rest of the run keeps its draws
  int unsigned latency_seed;
  local int unsigned latency_state;

  // Quads at one quad position are held until a group is complete, then
  // returned one at a time from the youngest to the oldest. The group is let
  // go after reverse_hold cycles to stay clear of the age watchdog.
  bit reverse_enable;
  int reverse_x;
  int reverse_y;
  int reverse_group = 4;
  int reverse_hold = 400;
  tb_return_t held[$];
  int held_lane[$];
  longint unsigned held_since;
  tb_return_t release_queue[$];
  int release_lane[$];
  bit releasing;
  int reversed_groups;
  int reversed_quads;
  int reverse_order_faults;
  int group_sizes[$];
  local int release_group[$];
  local int previous_group = -1;
  local int group_serial;
  local longint unsigned previous_dispatch;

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
    void'(model.draw_declares(id, handle[0], may_discard, shader_depth));
    if (may_discard) r.keep = fsn_ref_shader::keep(handle, id, d.quad_x, d.quad_y);
    if (shader_depth && fsn_ref_shader::depth_valid(handle, id, d.quad_x, d.quad_y)) begin
      r.depth_valid = 1;
      for (int p = 0; p < 4; p++) begin
        r.depth[p] = fsn_ref_shader::depth(handle, id, d.quad_x, d.quad_y, p);
      end
    end
    return r;
  endfunction

  // A reset restarts the tag generations, so the tags seen before it are
  // forgotten to keep a spurious return from naming a live quad.
  function void reset();
    for (int lane = 0; lane < LANES; lane++) begin
      pending[lane].delete();
      injected[lane].delete();
    end
    dispatched_at.delete();
    returned_at.delete();
    last_tag.delete();
    held.delete();
    held_lane.delete();
    release_queue.delete();
    release_lane.delete();
    release_group.delete();
    releasing = 0;
    latency_state = 0;
    in_flight = 0;
  endfunction

  // everything that a stream leaves behind, for the next stream on a reset block
  function void restart();
    reset();
    dispatches.delete();
    injected_taken.delete();
    dispatched_at.delete();
    returned_at.delete();
    last_tag.delete();
    lost_count = 0;
    bogus_sent = 0;
    reversed_groups = 0;
    reversed_quads = 0;
    reverse_order_faults = 0;
    group_sizes.delete();
    previous_group = -1;
    group_serial = 0;
    previous_dispatch = 0;
  endfunction

  function int unsigned latency();
    if (latency_seed == 0)
      return $urandom_range(knobs.shader_latency_min, knobs.shader_latency_max);
    if (latency_state == 0) latency_state = latency_seed;
    latency_state ^= latency_state << 13;
    latency_state ^= latency_state >> 17;
    latency_state ^= latency_state << 5;
    return knobs.shader_latency_min +
        latency_state % (knobs.shader_latency_max - knobs.shader_latency_min + 1);
  endfunction

  // youngest first, and the order of acceptance is checked when each is taken
  function void release_held();
    if (held.size() >= 2) reversed_groups++;
    group_serial++;
    group_sizes.push_back(held.size());
    while (held.size() > 0) begin
      release_queue.push_back(held.pop_back());
      release_lane.push_back(held_lane.pop_back());
      release_group.push_back(group_serial);
    end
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
    bit presenting_injected[LANES];
    while (!stop) begin
      @(posedge vif.clk);
      if (paused) continue;
      if (vif.rst_n !== 1'b1) begin
        reset();
        presenting = '{default: 0};
        presenting_injected = '{default: 0};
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
          end else if (reverse_enable && d.quad.quad_x == reverse_x && d.quad.quad_y == reverse_y)
          begin
            r.payload = payload_of(d.quad);
            r.due = vif.cycle;
            if (held.size() == 0) held_since = vif.cycle;
            held.push_back(r);
            held_lane.push_back(lane);
            in_flight++;
          end else begin
            r.payload = payload_of(d.quad);
            r.due = vif.cycle + latency();
            pending[lane].push_back(r);
            in_flight++;
          end
        end
        if (presenting[lane] && vif.ret_ready[lane] === 1'b1) begin
          presenting[lane] = 0;
          vif.ret_valid[lane] <= 1'b0;
          if (presenting_injected[lane]) begin
            presenting_injected[lane] = 0;
            injected_taken.push_back(vif.cycle);
          end else if (releasing && release_lane.size() > 0 && release_lane[0] == lane) begin
            tb_return_t taken = release_queue.pop_front();
            int group = release_group.pop_front();
            longint unsigned dispatched = dispatched_at[taken.payload.tag.idx];
            if (group == previous_group && dispatched >= previous_dispatch) reverse_order_faults++;
            previous_group = group;
            previous_dispatch = dispatched;
            void'(release_lane.pop_front());
            reversed_quads++;
            releasing = 0;
          end
        end
        if (held.size() >= reverse_group || (held.size() > 0 &&
                                              vif.cycle - held_since > reverse_hold))
          release_held();
        if (!presenting[lane] && !releasing && release_lane.size() > 0 && release_lane[0] == lane)
        begin
          vif.ret[lane] <= release_queue[0].payload;
          vif.ret_valid[lane] <= 1'b1;
          returned_at[release_queue[0].payload.tag.idx] = vif.cycle;
          presenting[lane] = 1;
          releasing = 1;
          in_flight--;
        end else if (!presenting[lane] && injected[lane].size() > 0) begin
          vif.ret[lane] <= injected[lane].pop_front();
          vif.ret_valid[lane] <= 1'b1;
          presenting[lane] = 1;
          presenting_injected[lane] = 1;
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
        vif.disp_ready[lane] <= $urandom_range(0, 99) >= knobs.disp_stall && !hold_dispatch;
      end
    end
  endtask
endclass
