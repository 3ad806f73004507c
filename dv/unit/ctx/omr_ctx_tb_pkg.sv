// omr_ctx_tb_pkg: the classes of the context cache unit testbench, one per file.
`include "omr_defs.vh"

package omr_ctx_tb_pkg;
  import omr_ctx_tb_cfg_pkg::*;

  typedef class ctx_scoreboard;
  typedef class ctx_dram_model;

  `include "ctx_rng.svh"
  `include "ctx_report.svh"
  `include "ctx_cover.svh"
  `include "ctx_lat_stat.svh"
  `include "ctx_op.svh"
  `include "ctx_line_model.svh"
  `include "ctx_fill_rec.svh"
  `include "ctx_err_exp.svh"
  `include "ctx_rd_req.svh"
  `include "ctx_wr_req.svh"
  `include "ctx_traffic.svh"
  `include "ctx_scoreboard.svh"
  `include "ctx_dram_model.svh"
  `include "ctx_client_agent.svh"
  `include "ctx_env.svh"
  `include "ctx_refuse_mon.svh"
  `include "ctx_test.svh"
  `include "ctx_test_random.svh"
  `include "ctx_test_merge.svh"
  `include "ctx_test_wb_race.svh"
  `include "ctx_test_set_conflict.svh"
  `include "ctx_test_one_qid.svh"
  `include "ctx_test_storm.svh"
  `include "ctx_test_reset.svh"
  `include "ctx_test_all_hit.svh"
  `include "ctx_test_miss_lat.svh"
  `include "ctx_test_nonblock.svh"
  `include "ctx_test_dbg.svh"
  `include "ctx_test_fill_err.svh"
  `include "ctx_test_wb_err.svh"
  `include "ctx_test_wb_policy.svh"
  `include "ctx_test_miss_tput.svh"
  `include "ctx_test_q1024.svh"
  `include "ctx_test_hit_pattern.svh"
  `include "ctx_test_conflict_hit.svh"

  // The test named by +test=NAME; null for an unknown name.
  function automatic ctx_test create_test(string name, ctx_env env);
    ctx_test_random       t_random;
    ctx_test_merge        t_merge;
    ctx_test_wb_race      t_wb_race;
    ctx_test_set_conflict t_set_conflict;
    ctx_test_one_qid      t_one_qid;
    ctx_test_storm        t_storm;
    ctx_test_reset        t_reset;
    ctx_test_all_hit      t_all_hit;
    ctx_test_miss_lat     t_miss_lat;
    ctx_test_nonblock     t_nonblock;
    ctx_test_dbg          t_dbg;
    ctx_test_fill_err     t_fill_err;
    ctx_test_wb_err       t_wb_err;
    ctx_test_wb_policy    t_wb_policy;
    ctx_test_miss_tput    t_miss_tput;
    ctx_test_q1024        t_q1024;
    ctx_test_hit_pattern  t_hit_pattern;
    ctx_test_conflict_hit t_conflict_hit;
    case (name)
      "random": begin
        t_random = new(env, name);
        return t_random;
      end
      "merge": begin
        t_merge = new(env, name);
        return t_merge;
      end
      "wb_race": begin
        t_wb_race = new(env, name);
        return t_wb_race;
      end
      "set_conflict": begin
        t_set_conflict = new(env, name);
        return t_set_conflict;
      end
      "one_qid": begin
        t_one_qid = new(env, name);
        return t_one_qid;
      end
      "storm": begin
        t_storm = new(env, name);
        return t_storm;
      end
      "reset": begin
        t_reset = new(env, name);
        return t_reset;
      end
      "all_hit": begin
        t_all_hit = new(env, name);
        return t_all_hit;
      end
      "miss_lat": begin
        t_miss_lat = new(env, name);
        return t_miss_lat;
      end
      "nonblock": begin
        t_nonblock = new(env, name);
        return t_nonblock;
      end
      "dbg": begin
        t_dbg = new(env, name);
        return t_dbg;
      end
      "fill_err": begin
        t_fill_err = new(env, name);
        return t_fill_err;
      end
      "wb_err": begin
        t_wb_err = new(env, name);
        return t_wb_err;
      end
      "wb_policy": begin
        t_wb_policy = new(env, name);
        return t_wb_policy;
      end
      "miss_tput": begin
        t_miss_tput = new(env, name);
        return t_miss_tput;
      end
      "q1024": begin
        t_q1024 = new(env, name);
        return t_q1024;
      end
      "hit_pattern": begin
        t_hit_pattern = new(env, name);
        return t_hit_pattern;
      end
      "conflict_hit": begin
        t_conflict_hit = new(env, name);
        return t_conflict_hit;
      end
      default: return null;
    endcase
  endfunction
endpackage
