// Reference model pooling of listed bags

module tb_model_pool;

  import ion_ref_pkg::*;

  initial begin
    ion_ref_model model;
    string in_path;
    string out_path;
    int fd_in;
    int fd_out;
    int mode;
    int rows_count;
    int dim;
    int code;
    int bags;
    logic [15:0] rows[$][$];
    logic [15:0] row[$];
    logic [15:0] weights[$];
    logic [31:0] result[$];
    logic [15:0] word;
    string kind;
    logic [31:0] scale;
    logic [31:0] bias;
    logic [7:0] q_code;
    logic [7:0] codes[$];
    logic [31:0] x[$];
    logic [31:0] q8_rows[$][$];

    model = new();
    if (!$value$plusargs("bags=%s", in_path)) $fatal(1, "no +bags= file given");
    if (!$value$plusargs("result=%s", out_path)) $fatal(1, "no +result= file given");
    fd_in = $fopen(in_path, "r");
    if (fd_in == 0) $fatal(1, "cannot open %s", in_path);
    fd_out = $fopen(out_path, "w");
    if (fd_out == 0) $fatal(1, "cannot open %s", out_path);

    // Pool bags until the file ends
    bags = 0;
    forever begin
      rows.delete();
      q8_rows.delete();
      weights.delete();
      result.delete();
      code = $fscanf(fd_in, " %s %d %d %d", kind, mode, rows_count, dim);
      if (code != 4) break;

      // Read a Q8 bag: weight, scale, bias and codes per row
      if (kind == "qbag") begin
        for (int i = 0; i < rows_count; i++) begin
          codes.delete();
          code = $fscanf(fd_in, " %h %h %h", word, scale, bias);
          if (code != 3) $fatal(1, "qbag %0d row %0d: unreadable weight, scale or bias", bags, i);
          weights.push_back(word);
          for (int e = 0; e < dim; e++) begin
            code = $fscanf(fd_in, " %h", q_code);
            codes.push_back(q_code);
          end
          model.dequant_row(codes, scale, bias, x);
          q8_rows.push_back(x);
        end
        model.pool_bag_q8(mode, dim, q8_rows, weights, result);
      end else if (kind == "bag") begin
        for (int i = 0; i < rows_count; i++) begin
          row.delete();
          code = $fscanf(fd_in, " %h", word);
          weights.push_back(word);
          for (int e = 0; e < dim; e++) begin
            code = $fscanf(fd_in, " %h", word);
            row.push_back(word);
          end
          rows.push_back(row);
        end
        model.pool_bag(mode, dim, rows, weights, result);
      end else begin
        $fatal(1, "unknown bag kind '%s' after %0d bags", kind, bags);
      end
      $fwrite(fd_out, "result");
      foreach (result[e]) $fwrite(fd_out, " %08h", result[e]);
      $fwrite(fd_out, "\n");
      bags++;
      if (bags % 200 == 0) $display("model: %0d bags pooled", bags);
    end
    $fclose(fd_out);
    $display("model: %0d bags pooled in all", bags);
    $finish;
  end

endmodule
