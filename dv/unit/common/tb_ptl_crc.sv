// CRC-32 and CRC-16 against zlib and binascii vectors
module tb;

  // 64-bit and 16-bit instances of each code
  logic [31:0] crc32_in;
  logic [63:0] data;
  logic [ 3:0] nbytes_wide;
  logic [ 1:0] nbytes_narrow;
  logic [31:0] crc32_wide;
  logic [31:0] crc32_narrow;
  logic [15:0] crc16_in;
  logic [15:0] crc16_wide;
  logic [15:0] crc16_narrow;

  ptl_crc32 #(
      .BYTES(8)
  ) crc32_8 (
      .crc_in (crc32_in),
      .data   (data),
      .nbytes (nbytes_wide),
      .crc_out(crc32_wide)
  );

  ptl_crc32 #(
      .BYTES(2)
  ) crc32_2 (
      .crc_in (crc32_in),
      .data   (data[15:0]),
      .nbytes (nbytes_narrow),
      .crc_out(crc32_narrow)
  );

  ptl_crc16 #(
      .BYTES(8)
  ) crc16_8 (
      .crc_in (crc16_in),
      .data   (data),
      .nbytes (nbytes_wide),
      .crc_out(crc16_wide)
  );

  ptl_crc16 #(
      .BYTES(2)
  ) crc16_2 (
      .crc_in (crc16_in),
      .data   (data[15:0]),
      .nbytes (nbytes_narrow),
      .crc_out(crc16_narrow)
  );

  initial begin
    string        path;
    int           fd;
    int           fields;
    int           lines;
    int           narrow_lines;
    int           errors;
    logic  [ 3:0] nbytes;
    logic  [31:0] crc32_expect;
    logic  [15:0] crc16_expect;

    if (!$value$plusargs("crc_vectors=%s", path)) begin
      path = "dv/tests/cases/crc_vectors.hex";
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end

    lines = 0;
    narrow_lines = 0;
    errors = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h %h %h %h %h\n", nbytes, data, crc32_in, crc32_expect, crc16_in,
                       crc16_expect);
      if (fields != 6) begin
        break;
      end
      nbytes_wide   = nbytes;
      nbytes_narrow = (nbytes <= 2) ? nbytes[1:0] : 2'd0;
      #1;
      lines++;
      if (crc32_wide !== crc32_expect || crc16_wide !== crc16_expect) begin
        errors++;
        $error("8-byte line %0d: n=%0d crc32 %h exp %h, crc16 %h exp %h", lines, nbytes,
               crc32_wide, crc32_expect, crc16_wide, crc16_expect);
      end
      if (nbytes <= 2) begin
        narrow_lines++;
        if (crc32_narrow !== crc32_expect || crc16_narrow !== crc16_expect) begin
          errors++;
          $error("2-byte line %0d: n=%0d crc32 %h exp %h, crc16 %h exp %h", lines, nbytes,
                 crc32_narrow, crc32_expect, crc16_narrow, crc16_expect);
        end
      end
      if (errors > 10) begin
        $fatal(1, "too many mismatches");
      end
    end
    $fclose(fd);

    if (lines < 1000 || narrow_lines < 300) begin
      $fatal(1, "only %0d vectors read (%0d narrow) from %s", lines, narrow_lines, path);
    end
    if (errors == 0) begin
      $display("PASS tb_ptl_crc");
    end
    $finish;
  end

endmodule
