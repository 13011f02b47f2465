module tb_clip_fan;
  import fsn_pkg::*;

  localparam int unsigned Vertices = 9;
  localparam int unsigned IndexWidth = 4;
  localparam int unsigned Watchdog = 4000000;

  typedef logic [IndexWidth-1:0] index_t;

  typedef struct {
    int unsigned count;
    fsn_cull_e cull;
    logic front_ccw;
    fsn_snap_vertex_t [Vertices-1:0] vertex;
  } polygon_t;

  typedef struct {
    logic empty;
    logic last;
    logic front;
    index_t [2:0] corner;
  } push_t;

  typedef struct {
    push_t pushes[$];
    logic  degenerate;
    logic  facing;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // stimulus and expectations
  polygon_t polygons[$];
  expect_t  expected[$];

  task automatic load();
    int fd;
    int unsigned words[3+2*Vertices];
    polygon_t polygon;
    expect_t want;
    int unsigned pushes;
    int unsigned degenerate;
    int unsigned facing;
    fd = $fopen("cut_polygons.txt", "r");
    if (fd == 0) $fatal(1, "cannot open cut_polygons.txt");
    while ($fscanf(
        fd, "%h", words[0]
    ) == 1) begin
      for (int i = 1; i < $size(words); i++) begin
        if ($fscanf(fd, "%h", words[i]) != 1) $fatal(1, "short line in cut_polygons.txt");
      end
      polygon.count = words[0];
      polygon.cull = fsn_cull_e'(words[1][1:0]);
      polygon.front_ccw = words[2][0];
      polygon.vertex = '0;
      for (int k = 0; k < Vertices; k++) begin
        polygon.vertex[k].x = fix_t'(words[3+2*k]);
        polygon.vertex[k].y = fix_t'(words[4+2*k]);
        polygon.vertex[k].z = k;
      end
      polygons.push_back(polygon);
    end
    $fclose(fd);

    fd = $fopen("cut_expect.txt", "r");
    if (fd == 0) $fatal(1, "cannot open cut_expect.txt");
    while ($fscanf(
        fd, "%d %d %d", pushes, degenerate, facing
    ) == 3) begin
      want.pushes.delete();
      want.degenerate = degenerate[0];
      want.facing = facing[0];
      for (int i = 0; i < pushes; i++) begin
        push_t push;
        int unsigned value[6];
        for (int j = 0; j < 6; j++) begin
          if ($fscanf(fd, "%h", value[j]) != 1) $fatal(1, "short line in cut_expect.txt");
        end
        push.empty  = value[0][0];
        push.last   = value[1][0];
        push.front  = value[2][0];
        push.corner = {index_t'(value[5]), index_t'(value[4]), index_t'(value[3])};
        want.pushes.push_back(push);
      end
      expected.push_back(want);
    end
    $fclose(fd);
    if (polygons.size() == 0 || polygons.size() != expected.size()) begin
      $fatal(1, "%0d polygons and %0d expectations", polygons.size(), expected.size());
    end
  endtask

  // unit under test
  logic start;
  index_t count;
  fsn_snap_vertex_t [Vertices-1:0] vertex;
  fsn_cull_e cull;
  logic front_ccw;
  logic push_valid;
  fsn_snap_vertex_t [2:0] push_vertex;
  logic push_front;
  logic push_last;
  logic push_empty;
  logic push_ready;
  logic done;
  logic culled_degenerate;
  logic culled_facing;

  fsn_clip_fan #(
      .VERTICES(Vertices),
      .INDEX_W (IndexWidth)
  ) u_fan (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .abort_i            (1'b0),
      .start_i            (start),
      .count_i            (count),
      .vertex_i           (vertex),
      .cull_i             (cull),
      .front_ccw_i        (front_ccw),
      .push_valid_o       (push_valid),
      .push_vertex_o      (push_vertex),
      .push_front_o       (push_front),
      .push_last_o        (push_last),
      .push_empty_o       (push_empty),
      .push_ready_i       (push_ready),
      .done_o             (done),
      .culled_degenerate_o(culled_degenerate),
      .culled_facing_o    (culled_facing)
  );

  // one polygon at a time, held until its last push
  int ready_pct = 100;
  int mismatches = 0;
  int current = -1;
  int pushes_seen;
  bit degenerate_seen;
  bit facing_seen;
  longint cycle = 0;

  function automatic void fail(string what);
    $error("polygon %0d: %s", current, what);
    mismatches++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog: no finish after %0d cycles", Watchdog);
    push_ready <= ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && current >= 0 && push_valid && push_ready) begin
      push_t want;
      if (pushes_seen >= expected[current].pushes.size()) begin
        fail("more pushes than expected");
      end else begin
        want = expected[current].pushes[pushes_seen];
        if (push_empty != want.empty || push_last != want.last) begin
          fail($sformatf(
               "push %0d empty %0b last %0b, expected %0b %0b",
               pushes_seen,
               push_empty,
               push_last,
               want.empty,
               want.last
               ));
        end else if (!want.empty) begin
          for (int k = 0; k < 3; k++) begin
            if (push_vertex[k] != vertex[want.corner[k]]) begin
              fail($sformatf(
                   "push %0d corner %0d is vertex %0d, expected %0d",
                   pushes_seen,
                   k,
                   push_vertex[k].z,
                   want.corner[k]
                   ));
            end
          end
          if (push_front != want.front) fail($sformatf("push %0d facing", pushes_seen));
        end
      end
      pushes_seen++;
    end
    if (rst_n && current >= 0) begin
      if (culled_degenerate) degenerate_seen = 1'b1;
      if (culled_facing) facing_seen = 1'b1;
    end
  end

  string name = "geom_clip_cut";

  initial begin
    void'($value$plusargs("name=%s", name));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    load();
    start = 1'b0;
    count = '0;
    vertex = '0;
    cull = CULL_NONE;
    front_ccw = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    foreach (polygons[i]) begin
      current = i;
      pushes_seen = 0;
      degenerate_seen = 1'b0;
      facing_seen = 1'b0;
      count <= index_t'(polygons[i].count);
      vertex <= polygons[i].vertex;
      cull <= polygons[i].cull;
      front_ccw <= polygons[i].front_ccw;
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      do @(posedge clk); while (!done);
      @(posedge clk);
      if (pushes_seen != expected[i].pushes.size()) begin
        fail($sformatf("%0d pushes, expected %0d", pushes_seen, expected[i].pushes.size()));
      end
      if (degenerate_seen != expected[i].degenerate || facing_seen != expected[i].facing) begin
        fail($sformatf(
             "culls %0b %0b, expected %0b %0b",
             degenerate_seen,
             facing_seen,
             expected[i].degenerate,
             expected[i].facing
             ));
      end
    end

    $display("%0d polygons checked in %0d cycles", polygons.size(), cycle);
    if (mismatches != 0) $fatal(1, "%0d mismatches", mismatches);
    $display("PASS %s", name);
    $finish;
  end

endmodule
