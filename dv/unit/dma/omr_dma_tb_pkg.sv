// omr_dma_tb_pkg: the classes of the DMA engine unit testbench, one per file, and the test
// registry.
package omr_dma_tb_pkg;
  import omr_dma_tb_cfg_pkg::*;

  typedef class dma_rd_txn;
  typedef class dma_wr_txn;
  typedef class dma_rxb_model;
  typedef class dma_axi_mem;
  typedef class dma_scoreboard;

  `include "dma_rng.svh"
  `include "dma_log.svh"
  `include "dma_component.svh"
  `include "dma_cover.svh"
  `include "dma_mem.svh"
  `include "dma_addr_map.svh"
  `include "dma_axi_burst.svh"
  `include "dma_rd_txn.svh"
  `include "dma_rd_req.svh"
  `include "dma_gat_frag.svh"
  `include "dma_gat_pkt.svh"
  `include "dma_wr_txn.svh"
  `include "dma_wr_req.svh"
  `include "dma_sc_req.svh"
  `include "dma_sc_plan.svh"
  `include "dma_err_plan.svh"
  `include "dma_ref_model.svh"
  `include "dma_scoreboard.svh"
  `include "dma_axi_mem.svh"
  `include "dma_rxb_frame.svh"
  `include "dma_rxb_read.svh"
  `include "dma_rxb_model.svh"
  `include "dma_rd_agent.svh"
  `include "dma_gat_agent.svh"
  `include "dma_wr_agent.svh"
  `include "dma_sc_agent.svh"
  `include "dma_ev_mon.svh"
  `include "dma_prio_mon.svh"
  `include "dma_env.svh"
  `include "dma_test.svh"
  `include "dma_test_random.svh"
  `include "dma_test_random_err.svh"
  `include "dma_test_rob_full.svh"
  `include "dma_test_rd_id_full.svh"
  `include "dma_test_rd_err.svh"
  `include "dma_test_wr_err.svh"
  `include "dma_test_gat_prio.svh"
  `include "dma_test_scat_retire.svh"
  `include "dma_test_scat_zero.svh"
  `include "dma_test_reset.svh"
  `include "dma_test_perf_gather.svh"
  `include "dma_test_perf_scatter.svh"

  // The test named by +test=NAME; null for an unknown name.
  function automatic dma_test create_test(string name, dma_env env);
    dma_test_random       t_random;
    dma_test_random_err   t_random_err;
    dma_test_rob_full     t_rob_full;
    dma_test_rd_id_full   t_rd_id_full;
    dma_test_rd_err       t_rd_err;
    dma_test_wr_err       t_wr_err;
    dma_test_gat_prio     t_gat_prio;
    dma_test_scat_retire  t_scat_retire;
    dma_test_scat_zero    t_scat_zero;
    dma_test_reset        t_reset;
    dma_test_perf_gather  t_perf_gather;
    dma_test_perf_scatter t_perf_scatter;
    case (name)
      "random": begin
        t_random = new(env, name);
        return t_random;
      end
      "random_err": begin
        t_random_err = new(env, name);
        return t_random_err;
      end
      "rob_full": begin
        t_rob_full = new(env, name);
        return t_rob_full;
      end
      "rd_id_full": begin
        t_rd_id_full = new(env, name);
        return t_rd_id_full;
      end
      "rd_err": begin
        t_rd_err = new(env, name);
        return t_rd_err;
      end
      "wr_err": begin
        t_wr_err = new(env, name);
        return t_wr_err;
      end
      "gat_prio": begin
        t_gat_prio = new(env, name);
        return t_gat_prio;
      end
      "scat_retire": begin
        t_scat_retire = new(env, name);
        return t_scat_retire;
      end
      "scat_zero": begin
        t_scat_zero = new(env, name);
        return t_scat_zero;
      end
      "reset": begin
        t_reset = new(env, name);
        return t_reset;
      end
      "perf_gather": begin
        t_perf_gather = new(env, name);
        return t_perf_gather;
      end
      "perf_scatter": begin
        t_perf_scatter = new(env, name);
        return t_perf_scatter;
      end
      default: return null;
    endcase
  endfunction
endpackage
