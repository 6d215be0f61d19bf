// Reference model arithmetic against the NumPy vectors.
module tb_model_vectors;
  import vd_tb_pkg::*;

  int fd;
  int mismatches;
  int vectors;

  task automatic check_scalar(string kind, longint got, longint expected, string detail);
    vd_log::checks++;
    if (got != expected) begin
      mismatches++;
      vd_log::error($sformatf("%s %s: model %0d, NumPy %0d", kind, detail, got, expected));
    end
  endtask

  task automatic read_values(string tag, int count, output int values[]);
    string found;
    values = new[count];
    void'($fscanf(fd, "%s", found));
    if (found != tag) $fatal(1, "vector file: expected %s, found %s", tag, found);
    foreach (values[i]) void'($fscanf(fd, "%d", values[i]));
  endtask

  task automatic pool_vector();
    int mode;
    int mult;
    int shift;
    int count;
    int lanes;
    int weights[];
    int row_values[];
    int expected_acc[];
    int expected_out[];
    int expected_sat[];
    int acc[];
    byte out[];
    byte row[];
    int saturated;
    void'($fscanf(fd, "%d %d %d %d %d", mode, mult, shift, count, lanes));
    read_values("W", count, weights);
    acc = new[lanes];
    foreach (acc[i]) acc[i] = 0;
    row = new[lanes];
    for (int n = 0; n < count; n++) begin
      read_values("E", lanes, row_values);
      foreach (row[i]) row[i] = byte'(row_values[i]);
      vd_ref::accumulate(mode, row, byte'(weights[n]), n == 0, acc);
    end
    read_values("A", lanes, expected_acc);
    read_values("O", lanes, expected_out);
    read_values("T", 1, expected_sat);
    vd_ref::requant(acc, mode, mult, shift, count, out, saturated);
    for (int i = 0; i < lanes; i++) begin
      check_scalar("accumulator", acc[i], expected_acc[i], $sformatf(
                   "mode %0d n %0d lane %0d", mode, count, i));
      check_scalar("output", out[i], expected_out[i], $sformatf(
                   "mode %0d n %0d M %0d shift %0d lane %0d", mode, count, mult, shift, i));
    end
    check_scalar("saturated lanes", saturated, expected_sat[0], $sformatf(
                 "mode %0d n %0d", mode, count));
  endtask

  initial begin
    string path;
    string tag;
    string comment;
    int a;
    int b;
    int expected;
    if (!$value$plusargs("VECTORS=%s", path)) path = "dv/tests/cases/numpy_vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fgets(comment, fd));
    while ($fscanf(
        fd, "%s", tag
    ) == 1) begin
      vectors++;
      case (tag)
        "S": begin
          void'($fscanf(fd, "%d %d %d", a, b, expected));
          check_scalar("srdhm", vd_ref::srdhm(a, b), expected, $sformatf("(%0d, %0d)", a, b));
        end
        "D": begin
          void'($fscanf(fd, "%d %d %d", a, b, expected));
          check_scalar("rdiv", vd_ref::rdiv(a, b), expected, $sformatf("(%0d, %0d)", a, b));
        end
        "R": begin
          void'($fscanf(fd, "%d %d", a, expected));
          check_scalar("recip", vd_ref::recip(a), expected, $sformatf("n %0d", a));
        end
        "H": begin
          longint unsigned id;
          longint unsigned seed;
          longint unsigned rows;
          longint unsigned row;
          void'($fscanf(fd, "%h %h %h %h", id, seed, rows, row));
          check_scalar("hash_row", longint'(vd_ref::hash_row(id, seed, rows)), longint'(row),
                       $sformatf("(0x%0h, 0x%0h, %0d)", id, seed, rows));
        end
        "P": pool_vector();
        default: $fatal(1, "vector file: unknown line %s", tag);
      endcase
    end
    $fclose(fd);
    $display("vectors %0d, checks %0d, mismatches %0d", vectors, vd_log::checks, mismatches);
    if (vectors > 4000 && mismatches == 0 && vd_log::errors == 0) $display("TEST PASSED");
    $finish;
  end
endmodule
