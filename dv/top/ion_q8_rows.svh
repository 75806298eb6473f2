// Q8 table rows

    // Byte of the scale in the last beat of a row, the bias follows it
    static function int unsigned q8_meta_byte(int unsigned dim);
      return (dim % 32 == 16) ? 16 : 0;
    endfunction

    // Scale and bias of an ordinary row: codes 0 to 255 give x from about bias to
    // bias + 255 * scale, which spans negative and positive values of 2^-4 to 2^4
    static function void q8_ordinary(longint unsigned h, output logic [31:0] scale,
                                     output logic [31:0] bias);
      int unsigned exponent;
      exponent = 117 + int'(h[2:0]);
      scale = {h[8:3] == 0, 8'(exponent), h[31:9]};
      case (h[34:32])
        3'd0: bias = {h[35], 31'b0};
        3'd1: bias = {1'b0, 8'(exponent + 5), h[63:41]};
        default: bias = {1'b1, 8'(exponent + 6 + int'(h[35])), h[63:41]};
      endcase
    endfunction

    // Scale and bias of one row of a class, drawn from h
    function void q8_class_meta(longint unsigned h, int unsigned pick, output logic [31:0] scale,
                                output logic [31:0] bias);
      logic [31:0] specials[8];
      specials = '{32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000, 32'h7F80_0001, 32'hFFFF_FFFF,
                   32'h7FA0_1234, 32'h7F80_0000, 32'hFF80_0000};
      q8_ordinary(h, scale, bias);
      pick -= q8_cancel_pm + q8_extreme_pm;

      // Zero scale: every element is the bias, with the sign of a zero product
      if (pick < q8_zero_scale_pm) begin
        scale = {h[40], 31'b0};
        return;
      end
      pick -= q8_zero_scale_pm;

      // Subnormal scale and a zero bias
      if (pick < q8_subnormal_pm) begin
        scale = {h[40], 8'd0, h[31:9]};
        bias = {h[41], 31'b0};
        return;
      end
      pick -= q8_subnormal_pm;

      // Scale so large that the higher codes overflow
      if (pick < q8_huge_pm) begin
        scale = {h[40], 8'(240 + h[44:41] % 14), h[31:9]};
        return;
      end

      // Infinite or NaN scale or bias
      if (h[45]) scale = specials[h[48:46]];
      else bias = specials[h[48:46]];
    endfunction

    // Write the last beat of every row of a Q8 version, and the code beats of the rows whose
    // codes are chosen: rows of extreme codes, and rows that cancel the row before them
    function void fill_q8_rows(ion_version v, longint unsigned seed);
      int unsigned last;
      int unsigned meta;
      last = v.dim / 32;
      meta = q8_meta_byte(v.dim);
      for (int unsigned r = 0; r < v.rows; r++) begin
        longint unsigned h;
        int unsigned pick;
        addr_t row_addr;
        beat_t beat;
        logic [31:0] scale;
        logic [31:0] bias;
        row_addr = v.base + addr_t'(r) * addr_t'(v.stride);
        h = mix64(seed ^ (longint'(r) << 24));
        pick = h[63:48] % 1000;

        // Copy the row before with the signs of its scale and bias flipped, so x negates
        if (r > 0 && pick < q8_cancel_pm) begin
          for (int unsigned k = 0; k <= last; k++) begin
            beat = mem.read_beat(row_addr - v.stride + k * 32);
            if (k == last) begin
              beat[meta*8+31] = !beat[meta*8+31];
              beat[(meta+4)*8+31] = !beat[(meta+4)*8+31];
            end
            mem.write_beat(row_addr + k * 32, beat);
          end
          continue;
        end

        // Fill unused bytes with noise that the engine must ignore
        beat = {mix64(h + 1), mix64(h + 2), mix64(h + 3), mix64(h + 4)};
        if (pick < q8_cancel_pm + q8_extreme_pm) begin
          q8_ordinary(h, scale, bias);
          for (int unsigned k = 0; k < last; k++) begin
            mem.write_beat(row_addr + k * 32, q8_extreme_codes(h, k));
          end
          if (meta != 0) begin
            beat_t codes;
            codes = q8_extreme_codes(h, last);
            beat[127:0] = codes[127:0];
          end
        end else if (pick < q8_cancel_pm + q8_extreme_pm + q8_zero_scale_pm + q8_subnormal_pm +
                     q8_huge_pm + q8_nonfinite_pm) begin
          q8_class_meta(h, pick, scale, bias);
        end else begin
          q8_ordinary(h, scale, bias);
        end
        beat[meta*8+:32] = scale;
        beat[(meta+4)*8+:32] = bias;
        mem.write_beat(row_addr + last * 32, beat);
      end
    endfunction

    // A beat of codes 0 and 255 only, in one of four patterns
    static function beat_t q8_extreme_codes(longint unsigned h, int unsigned k);
      beat_t beat;
      longint unsigned g;
      for (int e = 0; e < 32; e++) begin
        case (h[37:36])
          2'd0: beat[e*8+:8] = 8'h00;
          2'd1: beat[e*8+:8] = 8'hFF;
          2'd2: beat[e*8+:8] = (e % 2 == 0) ? 8'h00 : 8'hFF;
          default: begin
            g = mix64(h ^ (k * 32 + e));
            beat[e*8+:8] = g[0] ? 8'hFF : g[1] ? 8'h00 : g[2] ? 8'h01 : 8'hFE;
          end
        endcase
      end
      return beat;
    endfunction

    // Write one Q8 row from its codes, scale and bias
    function void write_q8_row(ion_version v, int unsigned row, logic [7:0] codes[],
                               logic [31:0] scale, logic [31:0] bias);
      addr_t row_addr;
      int unsigned meta;
      row_addr = v.base + addr_t'(row) * addr_t'(v.stride);
      meta = q8_meta_byte(v.dim);
      for (int unsigned k = 0; k <= v.dim / 32; k++) begin
        beat_t beat;
        beat = mem.read_beat(row_addr + k * 32);
        for (int e = 0; e < 32; e++) begin
          if (k * 32 + e < v.dim) beat[e*8+:8] = codes[k*32+e];
        end
        if (k == v.dim / 32) begin
          beat[meta*8+:32] = scale;
          beat[(meta+4)*8+:32] = bias;
        end
        mem.write_beat(row_addr + k * 32, beat);
      end
    endfunction
