// INTERACTION STREAMS, WRITES AND REGISTERS
localparam int STREAM_DENSE = 4;
localparam int STREAM_PROJ = 5;
localparam int WRITE_INTER = 3;
localparam bit [11:0] REG_CNT_TILE_STALL = 12'h074;
localparam bit [11:0] REG_CNT_SAMPLES = 12'h078;

// DESCRIPTOR CONTROL BITS
localparam int JC_INTERACT = 0;
localparam int JC_PROJECT = 1;
localparam int JC_INT32 = 2;
localparam int JC_KEEP_CACHE = 3;
localparam int JC_DIAG = 4;

// INTERACTION STATUS WORD AND RECORD
localparam int IS_FETCH = 4;
localparam int IS_PROJ_ERR = 8;
localparam int RESULT_PROJ_ERR_BIT = 8;  // in the record's result word

// INTERACTION LIMITS
localparam int MAX_INTER_ROWS = 32;
localparam int MAX_PROJ_COLS = 256;
localparam int MAX_WEIGHT_BYTES = 65536;

// Sizes of one job's interaction output
class vd_inter_shape;
  int features;
  int r0;
  bit diag;
  bit int32;
  bit project;
  int cols;
  int mult;
  int shift;

  function int rows();
    return features + 1;
  endfunction

  function int depth();
    return 64 * r0;
  endfunction

  function int tri_count();
    return diag ? rows() * (rows() + 1) / 2 : rows() * features / 2;
  endfunction

  function int tri_bytes();
    return 32 * ((tri_count() * (int32 ? 4 : 1) + 31) / 32);
  endfunction

  function int proj_count();
    return project ? rows() * cols : 0;
  endfunction

  function int proj_bytes();
    return 32 * ((proj_count() * 4 + 31) / 32);
  endfunction

  function int sample_bytes();
    return 32 + tri_bytes() + proj_bytes();
  endfunction

  function int weight_bytes();
    return project ? depth() * cols : 0;
  endfunction

  // Which part of a sample's output a byte offset falls in
  function string locate(int offset);
    int value;
    if (offset < 4) return "status word";
    if (offset < 32) return $sformatf("status block byte %0d", offset);
    offset -= 32;
    if (offset < tri_bytes()) begin
      value = offset / (int32 ? 4 : 1);
      if (value >= tri_count()) return $sformatf("triangle padding byte %0d", offset);
      return $sformatf("triangle value %0d", value);
    end
    offset -= tri_bytes();
    value = offset / 4;
    if (value >= proj_count()) return $sformatf("projection padding byte %0d", offset);
    return $sformatf(
        "projection value %0d (row %0d column %0d)", value, value / cols, value % cols
    );
  endfunction

  function string describe();
    string text;
    text = $sformatf("F+1 %0d R0 %0d %s", rows(), r0, int32 ? "INT32" : "INT8");
    if (diag) text = {text, " diagonal"};
    if (project) text = {text, $sformatf(" P %0d", cols)};
    return {text, $sformatf(" M %0d shift %0d", mult, shift)};
  endfunction
endclass

// INTERACTION ARITHMETIC
class vd_inter_ref;
  // X is rows() x depth() INT8, row i at byte i * depth()
  static function void clear_x(vd_inter_shape shape, output byte x[]);
    x = new[shape.rows() * shape.depth()];
    foreach (x[i]) x[i] = 0;
  endfunction

  // A row shorter than D stays zero padded
  static function void put_row(vd_inter_shape shape, inout byte x[], input int row,
                               input byte values[]);
    for (int k = 0; k < values.size() && k < shape.depth(); k++) x[row*shape.depth()+k] = values[k];
  endfunction

  static function int dot(vd_inter_shape shape, byte x[], int i, int j);
    int sum = 0;
    for (int k = 0; k < shape.depth(); k++) begin
      sum += int'(x[i*shape.depth()+k]) * int'(x[j*shape.depth()+k]);
    end
    return sum;
  endfunction

  // Packed lower triangle, row-major over (i, j)
  static function void gram(vd_inter_shape shape, byte x[], output int values[]);
    int n = 0;
    values = new[shape.tri_count()];
    for (int i = 0; i < shape.rows(); i++) begin
      for (int j = 0; j < (shape.diag ? i + 1 : i); j++) begin
        values[n] = dot(shape, x, i, j);
        n++;
      end
    end
  endfunction

  // X*W, row-major over (i, p); W row k at byte k * P
  static function void project(vd_inter_shape shape, byte x[], byte w[], output int values[]);
    values = new[shape.proj_count()];
    for (int i = 0; i < shape.rows(); i++) begin
      for (int p = 0; p < shape.cols; p++) begin
        int sum = 0;
        for (int k = 0; k < shape.depth(); k++) begin
          sum += int'(x[i*shape.depth()+k]) * int'(w[k*shape.cols+p]);
        end
        values[i*shape.cols+p] = sum;
      end
    end
  endfunction

  static function void put32(inout byte image[], input int offset, input int value);
    for (int b = 0; b < 4; b++) image[offset+b] = byte'(value >> (8 * b));
  endfunction

  // One sample's output bytes at inter_addr + s * Si
  static function void sample_image(input vd_inter_shape shape, input byte x[], input byte w[],
                                    input bit dense_err, input bit weight_err, output byte image[],
                                    output int saturated);
    int triangle[];
    int projection[];
    bit [31:0] status;
    image = new[shape.sample_bytes()];
    foreach (image[i]) image[i] = 0;
    saturated = 0;

    // triangle
    if (!dense_err) begin
      gram(shape, x, triangle);
      foreach (triangle[n]) begin
        if (shape.int32) put32(image, 32 + 4 * n, triangle[n]);
        else begin
          bit  lane_saturated;
          byte out;
          vd_ref::requant_lane(triangle[n], shape.mult, shape.shift, out, lane_saturated);
          image[32+n] = out;
          saturated += lane_saturated;
        end
      end
    end

    // projection
    if (shape.project && !dense_err && !weight_err) begin
      project(shape, x, w, projection);
      foreach (projection[n]) put32(image, 32 + shape.tri_bytes() + 4 * n, projection[n]);
    end

    // status word
    status = 0;
    status[IS_FETCH] = dense_err;
    status[IS_PROJ_ERR] = shape.project && weight_err;
    status[31:16] = 16'(saturated);
    put32(image, 0, status);
  endfunction
endclass
