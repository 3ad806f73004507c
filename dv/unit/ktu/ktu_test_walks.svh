// ktu_test_walks: walks in flight. In each round every client asks for its own cold key
// (distinct key cache slots), with every walk taking +walk_lat cycles (default 400). The
// requirement is four walks in flight at enclosure-100g (KTU_WALKS; boot-25g has two, and the
// clients beyond them replay and retry): the number of walk reads outstanding at once must
// reach KTU_WALKS and never exceed it, and every round's results must be correct. Clients
// without a walk slot must still complete. +n=N rounds.
class ktu_test_walks extends ktu_test;
  function new(string name, ktu_env env);
    super.new(name, env);
  endfunction

  virtual task body();
    int unsigned walk_lat = plusarg_int("walk_lat", 400);
    int unsigned rounds = (n > 40) ? 40 : n;
    env.set_gaps(0, 100);
    env.dram.lat_min = walk_lat;
    env.dram.lat_max = walk_lat;
    for (int k = 0; k < int'(rounds); k++) begin
      for (int c = 0; c < NCL; c++) begin
        ktu_region r = new_region(-1, 0);
        r.rights = 4'hF;
        install(r);
        void'(send(in_region(c, r)));
      end
      drain($sformatf("walk round %0d", k));
    end
    $display("walk reads outstanding at most %0d (KTU_WALKS %0d)", env.dram.max_out, KTU_WALKS);
    omr_report::measure("ktu_walks_in_flight_max", real'(env.dram.max_out), "walks");
    void'(check(
        env.dram.max_out == KTU_WALKS,
        $sformatf(
            "at most %0d walk reads outstanding with four clients missing, KTU_WALKS is %0d",
            env.dram.max_out,
            KTU_WALKS)
    ));
  endtask
endclass
