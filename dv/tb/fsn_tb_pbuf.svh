typedef struct {
  int draw_id;
  longint x[3];
  longint y[3];
  logic [31:0] z[3];
  logic [31:0] inv_w[3];
  logic [31:0] handle[3];
  logic [31:0] bary[3][2];
  bit front_facing;
  bit clipped;
  logic [511:0] state;
} tb_listed_triangle_t;

typedef tb_listed_triangle_t tb_listed_q[$];

// what the binner and the manager write, for the byte counts of the binner's rate
typedef enum {
  POOL_VERTEX,
  POOL_INDEX,
  POOL_BLOCK_HEADER,
  POOL_STATE,
  POOL_SEGMENT,
  POOL_LINK,
  POOL_TILE_HEADER,
  POOL_UNSTROBED,
  POOL_OTHER
} tb_pool_kind_e;

// one epoch of the parameter buffer, read from memory as its render starts
class fsn_tb_epoch;
  int pass_index;
  int epoch;
  longint unsigned cycle;
  tb_listed_q tiles[int];
  bit spilled[int];
  // a write to the pass's targets followed, so this was its final render
  bit final_render;
endclass

// Decodes the parameter buffer at the first pool read after binning writes, which
// is the start of a render, and compares each pass's tile lists over its epochs
// with the model's exact overlap after the run.
class fsn_tb_pbuf;
  virtual fsn_tb_if vif;
  fsn_tb_env env;
  fsn_tb_epoch epochs[$];
  longint unsigned pool_base;
  int pool_chunks;
  bit pool_written;
  int decode_errors;
  // corruption of the buffer at the start of the render numbered here (from 1)
  int corrupt_at;
  string corrupt_kind;
  bit corrupted;
  int renders;
  // kind of every 8-byte granule of the decoded lists, kept when asked for
  bit map_layout;
  tb_pool_kind_e granule_kind[longint unsigned];

  function new(fsn_tb_env env);
    this.env = env;
    this.vif = env.vif;
  endfunction

  // a new stream on a freshly reset block
  function void restart();
    epochs.delete();
    pool_base = env.scene.pool_base & ~longint'(40'hFFF);
    pool_chunks = env.scene.pool_chunks;
    pool_written = 0;
    decode_errors = 0;
    corrupted = 0;
    renders = 0;
    granule_kind.delete();
  endfunction

  function void mark(longint unsigned address, int bytes, tb_pool_kind_e kind);
    if (!map_layout) return;
    for (longint unsigned a = address; a < address + bytes; a += 8) granule_kind[a>>3] = kind;
  endfunction

  function bit in_pool(fsn_axi_ax_t ax);
    longint unsigned first = ax.addr;
    longint unsigned last = first + 16 * (longint'(ax.len) + 1);
    return first < pool_base + 4096 * longint'(pool_chunks) && last > pool_base;
  endfunction

  function bit in_targets(ref_pass pass, fsn_axi_ax_t ax);
    for (int t = 0; t < MAX_RTS; t++) begin
      fsn_target_desc_t d = pass.desc.target[t];
      longint unsigned low = d.base, high = low + longint'(d.pitch) * pass.desc.height;
      if (!pass.desc.target_enable[t]) continue;
      if (ax.addr < high && ax.addr + 16 * (longint'(ax.len) + 1) > low) return 1;
    end
    return 0;
  endfunction

  function void error(string what);
    decode_errors++;
    if (decode_errors <= 10) env.fail({"parameter buffer: ", what});
  endfunction

  function logic [7:0] byte_at(longint unsigned address);
    return env.dram.memory.exists(address) ? env.dram.memory[address] : 8'h00;
  endfunction

  function logic [31:0] word_at(longint unsigned address);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = byte_at(address + b);
    return value;
  endfunction

  function logic [23:0] coordinate_at(longint unsigned address);
    return {byte_at(address + 2), byte_at(address + 1), byte_at(address)};
  endfunction

  function void write_word(longint unsigned address, logic [31:0] value);
    for (int b = 0; b < 4; b++) env.dram.memory[address+b] = value[8*b+:8];
  endfunction

  function longint unsigned pointer_address(logic [31:0] pointer);
    return pool_base + 16 * longint'(pointer);
  endfunction

  function bit pointer_valid(logic [31:0] pointer);
    return longint'(pointer) < 256 * longint'(pool_chunks);
  endfunction

  static function int tile_count(ref_pass pass, int tile);
    return ((int'(pass.desc.width) + tile - 1) / tile) * ((int'(pass.desc.height) + tile - 1) / tile);
  endfunction

  function int header_epoch(ref_pass pass, int index);
    longint unsigned a = longint'(pass.desc.header_base) + 16 * index + 8;
    return {byte_at(a + 1), byte_at(a)};
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        pool_written = 0;
        continue;
      end
      if (vif.axi_req.aw_valid === 1'b1 && vif.axi_rsp.aw_ready === 1'b1) begin
        if (in_pool(vif.axi_req.aw)) pool_written = 1;
        if (epochs.size() > 0 && epochs[$].pass_index < env.model.passes.size())
          if (in_targets(env.model.passes[epochs[$].pass_index], vif.axi_req.aw))
            epochs[$].final_render = 1;
      end
      if (vif.axi_req.ar_valid === 1'b1 && vif.axi_rsp.ar_ready === 1'b1 && in_pool(
              vif.axi_req.ar
          ) && pool_written) begin
        pool_written = 0;
        renders++;
        pending_writes();
        decode();
        if (corrupt_at == renders) corrupt();
      end
    end
  endtask

  // a render starts only when every binning write has been answered
  function void pending_writes();
    foreach (env.dram.writes[i])
    if (in_pool(env.dram.writes[i].ax))
      error($sformatf(
            "render read the pool at cycle %0d with the write at %h unanswered",
            vif.cycle,
            env.dram.writes[i].ax.addr
            ));
    foreach (env.dram.aw_queue[i])
    if (in_pool(env.dram.aw_queue[i]))
      error($sformatf(
            "render read the pool at cycle %0d with the write at %h unanswered",
            vif.cycle,
            env.dram.aw_queue[i].addr
            ));
  endfunction

  // The rendering pass holds the newest epoch in its header array. Of passes that
  // share an array, the earliest that was neither aborted nor finally rendered is taken.
  function void decode();
    fsn_tb_epoch record = new();
    int best_epoch = 0, best_pass = -1;
    int tile = TB_CFG.tile_size;
    string owner[int];
    foreach (env.model.passes[p]) begin
      ref_pass pass = env.model.passes[p];
      bit done = pass.aborted;
      foreach (epochs[k]) if (epochs[k].pass_index == p && epochs[k].final_render) done = 1;
      if (done) continue;
      for (int n = 0; n < tile_count(pass, tile); n++) begin
        int value = header_epoch(pass, n);
        if (value > best_epoch) begin
          best_epoch = value;
          best_pass  = p;
        end
      end
    end
    if (best_pass < 0) begin
      error($sformatf("render read the pool at cycle %0d and no header holds a list", vif.cycle));
      return;
    end
    record.pass_index = best_pass;
    record.epoch = best_epoch;
    record.cycle = vif.cycle;
    begin
      ref_pass pass = env.model.passes[best_pass];
      for (int n = 0; n < tile_count(pass, tile); n++) begin
        longint unsigned h = longint'(pass.desc.header_base) + 16 * n;
        if (header_epoch(pass, n) != best_epoch) continue;
        record.spilled[n] = byte_at(h + 11) == 8'h01;
        record.tiles[n] =
            decode_list(n, word_at(h), word_at(h + 4), 3'(byte_at(h + 10)), best_epoch, owner);
      end
    end
    epochs.push_back(record);
    $display("[%0d] parameter buffer of pass %0d epoch %0d: %0d tiles listed", vif.cycle,
             best_pass, best_epoch, record.tiles.size());
  endfunction

  function void claim(ref string owner[int], input logic [31:0] pointer, input string stream);
    int chunk = int'(pointer / 256);
    if (!owner.exists(chunk)) owner[chunk] = stream;
    else if (owner[chunk] != stream)
      error($sformatf("chunk %0d holds both %s and %s", chunk, owner[chunk], stream));
  endfunction

  function tb_listed_q decode_list(int tile_index, logic [31:0] head, logic [31:0] tail,
                                   logic [2:0] tail_count, int epoch, ref string owner[int]);
    tb_listed_q list;
    logic [31:0] segment = head;
    int limit = 64 * pool_chunks;
    for (int visited = 0;; visited++) begin
      longint unsigned a = pointer_address(segment);
      int count;
      if (visited >= limit) begin
        error($sformatf("tile %0d: chain longer than %0d segments", tile_index, limit));
        break;
      end
      if (!pointer_valid(segment) || segment % 4 != 0) begin
        error($sformatf("tile %0d: segment pointer %h", tile_index, segment));
        break;
      end
      claim(owner, segment, "segments");
      mark(a, 56, POOL_SEGMENT);
      mark(a + 56, 8, POOL_LINK);
      count = segment == tail ? int'(tail_count) : int'(byte_at(a + 62) & 8'h07);
      if (count < 1 || count > 7)
        error($sformatf("tile %0d: segment %h with %0d entries", tile_index, segment, count));
      if (segment != tail && {byte_at(a + 61), byte_at(a + 60)} != 16'(epoch))
        error($sformatf(
              "tile %0d: link of segment %h from epoch %0d in epoch %0d",
              tile_index,
              segment,
              {
                byte_at(a + 61), byte_at(a + 60)
              },
              epoch
              ));
      for (int e = 0; e < count; e++)
      decode_entry(tile_index, word_at(a + 8 * e), word_at(a + 8 * e + 4), epoch, owner, list);
      if (segment == tail) break;
      segment = word_at(a + 56);
    end
    return list;
  endfunction

  function void decode_entry(int tile_index, logic [31:0] block, logic [31:0] mask, int epoch,
                             ref string owner[int], ref tb_listed_q list);
    longint unsigned a = pointer_address(block);
    int triangles, vertices, stride;
    bit bary;
    logic [31:0] state_pointer;
    logic [511:0] state;
    if (!pointer_valid(block)) begin
      error($sformatf("tile %0d: block pointer %h", tile_index, block));
      return;
    end
    claim(owner, block, "blocks");
    state_pointer = word_at(a);
    triangles = byte_at(a + 4);
    vertices = byte_at(a + 5);
    bary = byte_at(a + 6) & 8'h01;
    stride = bary ? 26 : 18;
    if (triangles < 1 || triangles > 32 || vertices < 3 || vertices > 96)
      error($sformatf(
            "tile %0d: block %h with %0d triangles and %0d vertices",
            tile_index,
            block,
            triangles,
            vertices
            ));
    if ({byte_at(a + 11), byte_at(a + 10)} != 16'(epoch))
      error($sformatf(
            "tile %0d: block %h from epoch %0d in epoch %0d",
            tile_index,
            block,
            {
              byte_at(a + 11), byte_at(a + 10)
            },
            epoch
            ));
    if ((a - pool_base) / 4096 != (a + 144 + stride * vertices - 1 - pool_base) / 4096)
      error($sformatf(
            "tile %0d: block %h of %0d vertices crosses its chunk", tile_index, block, vertices));
    if (mask == 0 || (triangles < 32 && (mask >> triangles) != 0))
      error($sformatf(
            "tile %0d: block %h mask %h for %0d triangles", tile_index, block, mask, triangles));
    if (!pointer_valid(state_pointer)) begin
      error($sformatf("tile %0d: block %h state pointer %h", tile_index, block, state_pointer));
      return;
    end
    claim(owner, state_pointer, "blocks");
    for (longint unsigned pad = a + 144 + stride * vertices; pad % 16 != 0; pad++)
    if (byte_at(pad) != 8'h00)
      error($sformatf(
            "tile %0d: block %h has %h in its padding at %h", tile_index, block, byte_at(pad), pad
            ));
    mark(a, 16, POOL_BLOCK_HEADER);
    mark(a + 16, 128, POOL_INDEX);
    mark(a + 144, (stride * vertices + 15) / 16 * 16, POOL_VERTEX);
    mark(pointer_address(state_pointer), 64, POOL_STATE);
    for (int b = 0; b < 64; b++) state[8*b+:8] = byte_at(pointer_address(state_pointer) + b);
    for (int i = 0; i < 32; i++) begin
      tb_listed_triangle_t t;
      logic [31:0] record;
      if (!mask[i]) continue;
      record = word_at(a + 16 + 4 * i);
      t.draw_id = {byte_at(a + 9), byte_at(a + 8)};
      t.front_facing = record[24];
      t.clipped = record[25];
      t.state = state;
      for (int k = 0; k < 3; k++) begin
        int j = record[8*k+:7];
        longint unsigned v = a + 144 + stride * j;
        if (j >= vertices)
          error($sformatf(
                "tile %0d: block %h triangle %0d names vertex %0d of %0d",
                tile_index,
                block,
                i,
                j,
                vertices
                ));
        t.x[k] = longint'(signed'(coordinate_at(v)));
        t.y[k] = longint'(signed'(coordinate_at(v + 3)));
        t.z[k] = word_at(v + 6);
        t.inv_w[k] = word_at(v + 10);
        t.handle[k] = word_at(v + 14);
        if (bary) begin
          t.bary[k][0] = word_at(v + 18);
          t.bary[k][1] = word_at(v + 22);
        end else begin
          t.bary[k][0] = k == 1 ? 32'h3F80_0000 : 32'h0;
          t.bary[k][1] = k == 2 ? 32'h3F80_0000 : 32'h0;
        end
      end
      list.push_back(t);
    end
  endfunction

  // Damage the buffer of the render about to start: the head of the last tile
  // with a list, the link of its first segment or the block pointer of its last
  // entry, each pointing past the pool, or the link of its first segment to itself.
  function void corrupt();
    fsn_tb_epoch record = epochs[$];
    ref_pass pass = env.model.passes[record.pass_index];
    int last_tile = -1;
    longint unsigned h;
    logic [31:0] head, tail;
    logic [31:0] outside = 32'(256 * pool_chunks + 4);
    foreach (record.tiles[n]) last_tile = n;
    if (last_tile < 0) return;
    h = longint'(pass.desc.header_base) + 16 * last_tile;
    head = word_at(h);
    tail = word_at(h + 4);
    case (corrupt_kind)
      "head": write_word(h, outside);
      "link": begin
        if (head == tail) return;
        write_word(pointer_address(head) + 56, outside);
      end
      "loop": begin
        if (head == tail) return;
        write_word(pointer_address(head) + 56, head);
      end
      default: begin
        int count = byte_at(h + 10) & 8'h07;
        write_word(pointer_address(tail) + 8 * (count - 1), outside);
      end
    endcase
    corrupted = 1;
    $display("[%0d] %s pointer of tile %0d damaged", vif.cycle, corrupt_kind, last_tile);
  endfunction

  static function bit same(tb_listed_triangle_t got, ref_triangle want);
    if (got.draw_id != int'(want.draw.draw_id) || got.front_facing != want.front_facing) return 0;
    if (got.state[$bits(fsn_render_state_t)-1:0] != want.draw.state.render) return 0;
    for (int k = 0; k < 3; k++) begin
      if (got.x[k] != want.x[k] || got.y[k] != want.y[k]) return 0;
      if (got.z[k] != want.z[k] || got.inv_w[k] != want.inv_w[k]) return 0;
      if (got.handle[k] != want.handle[k]) return 0;
      if (got.bary[k][0] != want.bary[k][0] || got.bary[k][1] != want.bary[k][1]) return 0;
    end
    return 1;
  endfunction

  static function string describe(tb_listed_triangle_t t);
    return $sformatf(
        "draw %0d (%0d, %0d) (%0d, %0d) (%0d, %0d) handles %h %h %h",
        t.draw_id,
        t.x[0],
        t.y[0],
        t.x[1],
        t.y[1],
        t.x[2],
        t.y[2],
        t.handle[0],
        t.handle[1],
        t.handle[2]
    );
  endfunction

  static function string describe_model(ref_triangle t);
    return $sformatf(
        "draw %0d (%0d, %0d) (%0d, %0d) (%0d, %0d) handles %h %h %h",
        t.draw.draw_id,
        t.x[0],
        t.y[0],
        t.x[1],
        t.y[1],
        t.x[2],
        t.y[2],
        t.handle[0],
        t.handle[1],
        t.handle[2]
    );
  endfunction

  // After the run: each tile's triangles over the epochs of its pass, against the
  // model, and the spilled flag of every tile listed after a partial render.
  function void compare();
    int mismatches = 0;
    foreach (env.model.passes[p]) begin
      ref_pass pass = env.model.passes[p];
      tb_listed_q got[int];
      bit listed[int];
      int renders_of_pass = 0;
      int model_entries = 0;
      if (!pass.ended || pass.aborted) continue;
      foreach (epochs[k]) begin
        if (epochs[k].pass_index != p) continue;
        foreach (epochs[k].tiles[n]) begin
          if (renders_of_pass > 0 && epochs[k].spilled[n] != listed.exists(n))
            error($sformatf(
                  "pass %0d epoch %0d tile %0d: spilled flag %0d",
                  p,
                  epochs[k].epoch,
                  n,
                  epochs[k].spilled[n]
                  ));
          foreach (epochs[k].tiles[n][i]) got[n].push_back(epochs[k].tiles[n][i]);
          listed[n] = 1;
        end
        renders_of_pass++;
      end
      foreach (pass.tile_triangles[n]) model_entries += pass.tile_triangles[n].size();
      $display("pass %0d: %0d renders decoded, %0d tile entries in the model", p, renders_of_pass,
               model_entries);
      if (renders_of_pass == 0 && model_entries > 0)
        error($sformatf("pass %0d: no render of its parameter buffer was seen", p));
      foreach (pass.tile_triangles[n]) begin
        int size = got.exists(n) ? got[n].size() : 0;
        for (int i = 0; i < pass.tile_triangles[n].size() || i < size; i++) begin
          string want_text = i < pass.tile_triangles[n].size() ? describe_model(
              pass.tile_triangles[n][i]
          ) : "none";
          if (i < size && i < pass.tile_triangles[n].size())
            if (same(got[n][i], pass.tile_triangles[n][i])) continue;
          mismatches++;
          if (mismatches <= 5)
            error($sformatf(
                  "pass %0d tile %0d triangle %0d: %s, expected %s",
                  p,
                  n,
                  i,
                  i < size ? describe(
                      got[n][i]
                  ) : "none",
                  want_text
                  ));
          break;
        end
      end
      foreach (got[n])
      if (!pass.tile_triangles.exists(n)) begin
        mismatches++;
        if (mismatches <= 5)
          error($sformatf(
                "pass %0d tile %0d: %0d triangles listed, none expected", p, n, got[n].size()));
      end
    end
    if (mismatches > 0) error($sformatf("%0d tiles differ from the exact overlap", mismatches));
  endfunction

endclass
