// Interaction reference model against the onnxruntime vectors.
module tb_inter_vectors;
  import vd_tb_pkg::*;

  int fd;
  int cases;
  int mismatches;

  task automatic read_hex(string tag, output byte values[]);
    string found;
    string text;
    void'($fscanf(fd, "%s %s", found, text));
    if (found != tag) $fatal(1, "vector file: expected %s, found %s", tag, found);
    values = new[text.len() / 2];
    foreach (values[i]) values[i] = byte'(text.substr(2 * i, 2 * i + 1).atohex());
  endtask

  task automatic check_case();
    vd_inter_shape shape;
    int beats[];
    bit dense_err;
    bit weight_err;
    byte row[];
    byte x[];
    byte w[];
    byte expected[];
    byte image[];
    int saturated;
    string found;
    shape = new();
    void'($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d",
        shape.features,
        shape.r0,
        shape.diag,
        shape.int32,
        shape.project,
        shape.cols,
        shape.mult,
        shape.shift,
        dense_err,
        weight_err
    ));
    beats = new[shape.features];
    void'($fscanf(fd, "%s", found));
    if (found != "B") $fatal(1, "vector file: expected B, found %s", found);
    foreach (beats[f]) void'($fscanf(fd, "%d", beats[f]));

    // X from the dense vector and embeddings of their own row sizes
    vd_inter_ref::clear_x(shape, x);
    read_hex("X", row);
    vd_inter_ref::put_row(shape, x, 0, row);
    for (int f = 0; f < shape.features; f++) begin
      read_hex("E", row);
      if (row.size() != 64 * beats[f]) $fatal(1, "case %0d: feature %0d row size", cases, f);
      vd_inter_ref::put_row(shape, x, f + 1, row);
    end
    if (shape.project) read_hex("W", w);
    read_hex("O", expected);

    vd_inter_ref::sample_image(shape, x, w, dense_err, weight_err, image, saturated);
    vd_log::checks++;
    if (image.size() != expected.size()) begin
      mismatches++;
      vd_log::error($sformatf(
                    "case %0d (%s): %0d bytes, onnxruntime %0d",
                    cases,
                    shape.describe(),
                    image.size(),
                    expected.size()
                    ));
      return;
    end
    foreach (image[i]) begin
      if (image[i] != expected[i]) begin
        mismatches++;
        vd_log::error($sformatf(
                      "case %0d (%s): byte %0d (%s) model 0x%02h, onnxruntime 0x%02h",
                      cases,
                      shape.describe(),
                      i,
                      shape.locate(
                          i
                      ),
                      image[i],
                      expected[i]
                      ));
        return;
      end
    end
  endtask

  initial begin
    string path;
    string tag;
    string comment;
    if (!$value$plusargs("VECTORS=%s", path)) path = "dv/tests/cases/onnx_inter_vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fgets(comment, fd));
    while ($fscanf(
        fd, "%s", tag
    ) == 1) begin
      if (tag != "C") $fatal(1, "vector file: unknown line %s", tag);
      cases++;
      check_case();
    end
    $fclose(fd);
    $display("cases %0d, checks %0d, mismatches %0d", cases, vd_log::checks, mismatches);
    if (cases >= 60 && mismatches == 0 && vd_log::errors == 0) $display("TEST PASSED");
    $finish;
  end
endmodule
