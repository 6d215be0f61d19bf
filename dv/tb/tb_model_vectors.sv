// Reference model arithmetic against the NumPy vectors.
module tb_model_vectors;
  import vd_tb_pkg::*;

  int fd;
  int mismatches;
  int vectors;
  int format_vectors;
  int varint_vectors;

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

  // One bag of a row format: rows, pooling, Df and requantization
  task automatic format_vector();
    int format;
    int frac;
    int mode;
    int mult;
    int shift;
    int count;
    int beats;
    int elems;
    int weights[];
    int expected_acc[];
    int expected_out[];
    int expected_tail[];
    int acc[];
    int lanes[];
    byte out[];
    int saturated;
    int clamps;
    bit flagged;
    bit first;
    string detail;
    void'($fscanf(
        fd, "%d %d %d %d %d %d %d %d", format, frac, mode, mult, shift, count, beats, elems
    ));
    detail = $sformatf("format %0d F %0d mode %0d n %0d R %0d Df %0d", format, frac, mode, count,
                       beats, elems);
    read_values("W", count, weights);
    acc = new[vd_ref::positions(format, beats)];
    foreach (acc[i]) acc[i] = 0;
    clamps  = 0;
    flagged = 0;
    first   = 1;
    for (int n = 0; n < count; n++) begin
      string kind;
      string hex;
      byte   row  [];
      void'($fscanf(fd, "%s", kind));
      if (kind == "B") begin
        void'($fscanf(fd, "%s", hex));
        row = new[hex.len() / 2];
        foreach (row[i]) row[i] = byte'(hex.substr(2 * i, 2 * i + 1).atohex());
      end else if (kind != "Z") $fatal(1, "vector file: expected a row, found %s", kind);
      if (vd_ref::row_flagged(format, row)) begin
        flagged = 1;
        continue;
      end
      clamps += vd_ref::accumulate_row(format, frac, mode, row, byte'(weights[n]), first, acc);
      first = 0;
    end
    read_values("A", acc.size(), expected_acc);
    read_values("O", acc.size(), expected_out);
    read_values("C", 3, expected_tail);
    vd_ref::readout(acc, format, elems, lanes);
    out = new[acc.size()];
    foreach (out[i]) out[i] = 0;
    saturated = 0;
    if (!flagged) vd_ref::requant(lanes, mode, mult, shift, count, out, saturated);
    for (int i = 0; i < acc.size(); i++) begin
      check_scalar("accumulator", acc[i], expected_acc[i], $sformatf("%s position %0d", detail, i));
      check_scalar("output", out[i], expected_out[i], $sformatf(
                   "%s M %0d shift %0d element %0d", detail, mult, shift, i));
    end
    check_scalar("saturated lanes", saturated, expected_tail[0], detail);
    check_scalar("clamped terms", clamps, expected_tail[1], detail);
    check_scalar("ROW_QPARAM", flagged, expected_tail[2], detail);
  endtask

  // One packed range: the model's decoding against the issued IDs and each item's flag
  task automatic range_vector();
    int count;
    int length;
    int issued;
    string hex;
    string errors;
    string flags;
    string tag;
    string detail;
    byte code[];
    byte state[];
    longint unsigned expected[];
    vd_packed_outcome outcome;
    void'($fscanf(fd, "%d %d %s %s %s", count, length, hex, errors, flags));
    void'($fscanf(fd, "%s %d", tag, issued));
    if (tag != "I") $fatal(1, "vector file: expected I, found %s", tag);
    expected = new[issued];
    foreach (expected[j]) void'($fscanf(fd, "%h", expected[j]));
    code  = new[length];
    state = new[length];
    foreach (code[i]) begin
      code[i]  = byte'(hex.substr(2 * i, 2 * i + 1).atohex());
      state[i] = errors[i] == "1" ? 8'd2 : 8'd1;
    end
    detail  = $sformatf("n %0d bytes %s errors %s", count, hex, errors);
    outcome = vd_ref::decode_packed(code, state, count);
    for (int j = 0; j < count; j++) begin
      string flag;
      flag = (outcome.flagged < 0 || j < outcome.flagged) ? "." :
          (outcome.cause == CAUSE_FETCH ? "F" : "B");
      vd_log::checks++;
      if (flag != flags.substr(j, j)) begin
        mismatches++;
        vd_log::error(
            $sformatf(
            "packed item %0d flag: model %s, Python %s; %s", j, flag, flags.substr(j, j), detail));
      end
    end
    check_scalar("issued items", outcome.flagged < 0 ? count : outcome.flagged, issued, detail);
    foreach (expected[j]) begin
      if (j >= outcome.ids.size()) break;
      vd_log::checks++;
      if (outcome.ids[j] != expected[j]) begin
        mismatches++;
        vd_log::error($sformatf(
                      "packed item %0d ID: model 0x%0h, Python 0x%0h; %s",
                      j,
                      outcome.ids[j],
                      expected[j],
                      detail
                      ));
      end
    end
  endtask

  // The testbench's encoder against Python's
  task automatic varint_vector();
    longint unsigned value;
    int length;
    string hex;
    string got;
    byte code[$];
    void'($fscanf(fd, "%h %d %s", value, length, hex));
    vd_varint::append(code, value, length);
    got = "";
    foreach (code[i]) got = {got, $sformatf("%02h", code[i])};
    vd_log::checks++;
    if (got != hex) begin
      mismatches++;
      vd_log::error($sformatf(
                    "varint of 0x%0h in %0d bytes: encoder %s, Python %s", value, length, got, hex
                    ));
    end
  endtask

  task automatic read_file(string path);
    string tag;
    string comment;
    int a;
    int b;
    int expected;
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
        "X": begin
          bit [15:0] half;
          int frac;
          int finite;
          format_vectors++;
          void'($fscanf(fd, "%h %d %d %d", half, frac, finite, expected));
          check_scalar("FP16 finite", vd_ref::fp16_finite(half), finite, $sformatf("0x%04h", half));
          if (finite) begin
            check_scalar("fixed point", vd_ref::fixed_point(half, frac), expected, $sformatf(
                         "0x%04h F %0d", half, frac));
          end
        end
        "T": begin
          int q;
          int scale;
          int bias;
          int mode;
          int weight;
          int clamped;
          bit seen;
          format_vectors++;
          void'($fscanf(
              fd, "%d %d %d %d %d %d %d", q, scale, bias, mode, weight, expected, clamped
          ));
          check_scalar("term", vd_ref::dequant_term(q, scale, bias, mode, byte'(weight), seen),
                       expected, $sformatf(
                       "q %0d S %0d B %0d mode %0d w %0d", q, scale, bias, mode, weight));
          check_scalar("term clamped", seen, clamped, $sformatf(
                       "q %0d S %0d B %0d mode %0d w %0d", q, scale, bias, mode, weight));
        end
        "F": begin
          format_vectors++;
          format_vector();
        end
        "K": begin
          varint_vectors++;
          range_vector();
        end
        "Z": begin
          varint_vectors++;
          varint_vector();
        end
        "Y": begin
          longint unsigned delta;
          longint unsigned value;
          varint_vectors++;
          void'($fscanf(fd, "%h %h", delta, value));
          check_scalar("zigzag", longint'(vd_varint::zigzag(delta)), longint'(value), $sformatf(
                       "0x%0h", delta));
        end
        default: $fatal(1, "vector file: unknown line %s", tag);
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    string path;
    if (!$value$plusargs("VECTORS=%s", path)) path = "dv/tests/cases/numpy_vectors.txt";
    read_file(path);
    if (!$value$plusargs("FORMAT_VECTORS=%s", path))
      path = "dv/tests/cases/numpy_format_vectors.txt";
    read_file(path);
    if (!$value$plusargs("VARINT_VECTORS=%s", path)) path = "dv/tests/cases/varint_vectors.txt";
    read_file(path);
    $display(
        "vectors %0d (%0d of the row formats, %0d of packed streams), checks %0d, mismatches %0d",
        vectors, format_vectors, varint_vectors, vd_log::checks, mismatches);
    if (vectors > 4000 && format_vectors > 4000 && varint_vectors > 2500 && mismatches == 0 &&
        vd_log::errors == 0)
      $display("TEST PASSED");
    $finish;
  end
endmodule
