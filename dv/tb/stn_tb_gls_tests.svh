      // NETLIST TEST
      // A case item of stn_tb_feature_tests::run. K = 40, a HARQ pair at K = 512 on two
      // soft buffers, and an encode job, kept short because the netlist runs slowly.
      "gls": begin
        stn_tb_job list[$];
        stn_tb_job first;
        int        rvs[$];
        list.push_back(valid_job(K_MIN));
        first = env.gen.make(512);
        first.d.iter_limit = ITER_W'(3);
        rvs.push_back(0);
        rvs.push_back(2);
        harq_chain(list, first, rvs, 1'b0, 1'b0, 100);
        list.push_back(encode_job(256, 1));
        foreach (list[i]) require(list[i], list[i].exp.status == STATUS_OK, "status OK");
        require(list[2], list[2].d.harq && list[2].d.sb_write, "HARQ with soft-buffer write");
        foreach (list[i]) env.submit(list[i], 1'b0);
        finish_jobs(1000000);
      end
