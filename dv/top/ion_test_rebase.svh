// Rebase of a ring with a completion write outstanding

    // Post jobs of two 12-row bags on a ring, then ring its doorbell
    task post_rebase_jobs(int r, ion_version v, int count);
      for (int n = 0; n < count; n++) begin
        ion_job_desc d;
        d = place_job(fixed_job_stim(v.rows, n % 3, n % 2, 2, 12), v.table_id, v.dim);
        post(r, d, 0);
      end
      doorbell(r);
    endtask

    // Rebase and resize writes to a disabled ring whose last completion write is unanswered, then
    // an accepted rebase that overtakes a read of the ring's completion index
    task test_rebase_cpl();
      localparam int Ring = 2;
      ion_version v;
      logic [63:0] mask;
      logic [31:0] data;
      logic [31:0] index_data;
      logic [31:0] previous[5];
      logic [5:0] rebase_regs[5] = '{RingDescLo, RingDescHi, RingSize, RingCplLo, RingCplHi};
      int unsigned index_want[3] = '{6, 6, 5};
      bit noted;
      bit read_done;
      longint unsigned start;
      expect_error_causes = 1;
      irq_enable = 32'h0200_00FF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(Ring, 3, 4);
      v = make_version(12, 64, 400, 128);
      stage(v);
      mask = 0;
      mask[12] = 1;
      commit(mask);
      start_service();

      // Hold the response of the sixth job's completion write
      axi.b_hold_addr = ring_cpl[Ring] + 5 * 32;
      axi.b_hold = 1;
      $display("[%0d] posting six jobs on ring %0d, the last completion write held", sys.cycle, Ring);
      post_rebase_jobs(Ring, v, 6);
      start = sys.cycle;
      while (!(axi.b_q.size() != 0 && axi.b_q[0].addr == axi.b_hold_addr) &&
             sys.cycle - start < 100000) begin
        @(posedge sys.clk);
      end
      ion_log::check(axi.b_q.size() != 0 && axi.b_q[0].addr == axi.b_hold_addr &&
                     sb.cpl_b_count[Ring] == 5, $sformatf(
                     "ring %0d: %0d completion writes answered and the sixth not written", Ring,
                     sb.cpl_b_count[Ring]));

      // Disable the ring, which stays busy while the completion write is outstanding
      drv.write(ring_reg(Ring, RingCtrl), 32'h0);
      repeat (200) @(posedge sys.clk);
      drv.read(ring_reg(Ring, RingStatus), data);
      ion_log::check(!data[0], $sformatf(
                     "RING_STATUS 0x%08h of ring %0d with a completion write outstanding", data,
                     Ring));
      $display("[%0d] ring %0d disabled with its sixth completion write outstanding", sys.cycle,
               Ring);

      // Try every rebase and resize write; each is refused and changes nothing
      foreach (rebase_regs[i]) drv.read(ring_reg(Ring, rebase_regs[i]), previous[i]);
      foreach (rebase_regs[i]) begin
        logic [31:0] change;
        change = (rebase_regs[i] == RingDescLo || rebase_regs[i] == RingCplLo) ? 32'h1000 : 32'h1;
        drv.write(ring_reg(Ring, rebase_regs[i]), previous[i] ^ change);
        drv.read(ring_reg(Ring, rebase_regs[i]), data);
        ion_log::check(data == previous[i], $sformatf(
                       "ring register 0x%02h of busy ring %0d reads 0x%08h after a refused write, was 0x%08h",
                       rebase_regs[i], Ring, data, previous[i]));
        drv.read(ring_reg(Ring, RingStatus), data);
        ion_log::check(data[5] && !data[0], $sformatf(
                       "RING_STATUS 0x%08h after a refused write of ring register 0x%02h", data,
                       rebase_regs[i]));
        drv.read(RegError, data);
        ion_log::check(data == 32'h8, $sformatf("ERROR 0x%08h after a refused write of ring register 0x%02h",
                                                data, rebase_regs[i]));
        drv.write(ring_reg(Ring, RingStatus), 32'h20);
        drv.write(RegError, 32'h8);
      end
      foreach (ring_idx_regs[i]) begin
        drv.read(ring_reg(Ring, ring_idx_regs[i]), data);
        ion_log::check(data == index_want[i], $sformatf(
                       "ring %0d index register 0x%02h reads %0d after refused rebases, expected %0d",
                       Ring, ring_idx_regs[i], data, index_want[i]));
      end

      // Release the response; the index reaches six and the ring goes idle
      axi.b_hold = 0;
      wait_ring_answered(Ring, 6, "released completion write");
      drv.poll(ring_reg(Ring, RingStatus), 32'h1, 32'h1, 20000, data);
      read_cpl_idx(Ring, data, noted);
      ion_log::check(noted && data == 6, $sformatf(
                     "ring %0d: completion index %0d after six answered completion writes", Ring,
                     data));

      // Queue a read of the completion index behind the held register port, then rebase the ring,
      // so that the read is answered after the accepted rebase write
      drv.read_lock.get();
      read_done = 0;
      fork
        begin
          read_cpl_idx(Ring, index_data, noted);
          read_done = 1;
        end
      join_none
      repeat (2) @(posedge sys.clk);
      $display("[%0d] rebasing idle ring %0d with a read of its completion index waiting",
               sys.cycle, Ring);
      ring_out(Ring);
      ring_size[Ring] = 1 << 4;
      ring_desc[Ring] = alloc(ring_size[Ring] * 64, 64);
      ring_cpl[Ring] = alloc(ring_size[Ring] * 32, 32);
      drv.write(ring_reg(Ring, RingDescLo), ring_desc[Ring][31:0]);
      drv.read_lock.put();
      start = sys.cycle;
      while (!read_done && sys.cycle - start < 1000) @(posedge sys.clk);
      ion_log::check(read_done && index_data == 0 && !noted, $sformatf(
                     "read of ring %0d's completion index overtaken by a rebase: done %0d, reads %0d, noted %0d",
                     Ring, read_done, index_data, noted));

      // Finish the rebase and check the new settings and indices
      drv.write(ring_reg(Ring, RingDescHi), ring_desc[Ring][47:32]);
      drv.write(ring_reg(Ring, RingCplLo), ring_cpl[Ring][31:0]);
      drv.write(ring_reg(Ring, RingCplHi), ring_cpl[Ring][47:32]);
      drv.write(ring_reg(Ring, RingSize), 4);
      drv.read(ring_reg(Ring, RingSize), data);
      ion_log::check(data == 4, $sformatf("RING_SIZE of idle ring %0d reads 0x%08h after a resize",
                                          Ring, data));
      drv.read(ring_reg(Ring, RingCplLo), data);
      ion_log::check(data == ring_cpl[Ring][31:0], $sformatf(
                     "RING_CPL_LO of idle ring %0d reads 0x%08h after a rebase", Ring, data));
      foreach (ring_idx_regs[i]) begin
        drv.read(ring_reg(Ring, ring_idx_regs[i]), data);
        ion_log::check(data == 0, $sformatf("ring %0d index register 0x%02h reads %0d after a rebase",
                                            Ring, ring_idx_regs[i], data));
      end
      drv.read(ring_reg(Ring, RingStatus), data);
      ion_log::check(data == 32'h1, $sformatf("RING_STATUS 0x%08h of ring %0d after a rebase", data,
                                              Ring));

      // Restart the ring and run three more jobs on it
      prod[Ring] = 0;
      rung[Ring] = 0;
      sb.set_ring(Ring, ring_desc[Ring], ring_size[Ring], ring_cpl[Ring]);
      ring_used[Ring] = 1;
      drv.write(ring_reg(Ring, RingCtrl), 32'h1);
      $display("[%0d] ring %0d enabled again, posting three jobs", sys.cycle, Ring);
      post_rebase_jobs(Ring, v, 3);
      wait_done();
      sb.final_checks(1);
    endtask
