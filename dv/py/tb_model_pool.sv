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
      weights.delete();
      result.delete();
      code = $fscanf(fd_in, " bag %d %d %d", mode, rows_count, dim);
      if (code != 3) break;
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
