package tb_admit_pkg;

  import sht_pkg::*;

  // deterministic generator, the same stream in every simulator
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    // uniform in lo..hi
    function int range(int lo, int hi);
      longint unsigned span;
      span = longint'(hi - lo + 1);
      return lo + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  typedef struct {
    bit admit;
    decision_e decision;
    drop_reason_e reason;
    charge_e charge;
    pool_t pool;
    bit lossless;
    bit spill;
  } exp_dec_t;

  // what a decision reads
  typedef struct {
    longint onchip;
    longint minimum;
    longint pool;
    longint shared;
    longint hdrm;
    longint desc;
  } view_t;

  // a release, with is_cls the class release of a multicast packet only, with is_rfe a
  // refill or spill event, or with is_read the spill engine's read release of a block
  typedef struct {
    longint     cycle;
    adm_rel_t   rel;
    longint     hdrm_part;
    bit         is_cls;
    bit         is_read;
    spill_rel_t read;
    bit         is_rfe;
    rf_evt_t    rfe;
    int         seq;
    bit         granted;
    longint     dram_before;
  } rel_rec_t;

  // the admission rules and the counter transitions, as the contract gives them
  class admit_model;
    // configuration
    bit lossless[NUM_ICLASS];
    int prio_pool[NUM_PRIOS];
    longint pool_size[NUM_POOLS];
    longint desc_reserve;
    bit dyn_thresh;
    bit ecn_mode;
    longint xoff_th[NUM_ICLASS];
    longint xon_th[NUM_ICLASS];
    longint hdrm_th[NUM_ICLASS];
    longint wred_min[NUM_WRED_PROFILES];
    longint wred_max[NUM_WRED_PROFILES];
    longint wred_slope[NUM_WRED_PROFILES];

    // counters
    longint onchip[NUM_QUEUES];
    longint min_used[NUM_QUEUES];
    longint pool_used[NUM_POOLS];
    longint refill_used;
    longint shared_used[NUM_ICLASS];
    longint hdrm_used[NUM_ICLASS];
    longint desc_used;
    bit xoff_state[NUM_ICLASS];
    logic [15:0] lfsr;
    bit class_done;

    // migration
    bit spill_en;
    longint refill_size;
    longint dram_q[NUM_QUEUES];
    longint dram_k[NUM_ICLASS];
    longint dram_total;
    bit dram_lost;

    function new();
      desc_reserve = 1024;
      refill_size  = 4096;
      for (int p = 0; p < NUM_POOLS; p++) pool_size[p] = 'h4000;
      for (int k = 0; k < NUM_ICLASS; k++) begin
        xoff_th[k] = 'hFFFF;
        xon_th[k]  = 'hFFFF;
      end
      reset();
    endfunction

    function void reset();
      foreach (onchip[q]) begin
        onchip[q]   = 0;
        min_used[q] = 0;
      end
      foreach (pool_used[p]) pool_used[p] = 0;
      foreach (shared_used[k]) begin
        shared_used[k] = 0;
        hdrm_used[k]   = 0;
        xoff_state[k]  = 0;
      end
      refill_used = 0;
      desc_used   = 0;
      foreach (dram_q[q]) dram_q[q] = 0;
      foreach (dram_k[k]) dram_k[k] = 0;
      dram_total = 0;
      dram_lost = 0;
      lfsr = 16'hACE1;
      class_done = 0;
    endfunction

    function int pool_of(iclass_t k);
      return prio_pool[k%NUM_PRIOS];
    endfunction

    // x^16 + x^14 + x^13 + x^11 + 1, shifting right
    function void lfsr_step();
      logic bit_in;
      bit_in = lfsr[0] ^ lfsr[2] ^ lfsr[3] ^ lfsr[5];
      lfsr   = {bit_in, lfsr[15:1]};
    endfunction

    function view_t view_of(adm_req_t req);
      view_t v;
      v.onchip = onchip[req.qid];
      v.minimum = min_used[req.qid];
      v.pool = pool_used[pool_of(req.iclass)];
      v.shared = shared_used[req.iclass];
      v.hdrm = hdrm_used[req.iclass];
      v.desc = desc_used;
      return v;
    endfunction

    // the view before a release that the decision may not have seen
    function void unsee(ref view_t v, input adm_req_t req, input rel_rec_t r, input bit queue_part,
                        input bit rest_part);
      longint n;
      n = r.rel.cells;
      if (r.is_cls) begin
        if (rest_part && r.rel.iclass == req.iclass) begin
          v.hdrm += r.hdrm_part;
          v.shared += n - r.hdrm_part;
        end
        return;
      end
      if (r.is_read) begin
        if (r.read.qid == req.qid && queue_part) begin
          v.onchip += r.read.cells;
          v.minimum += r.read.min_cells;
        end
        if (rest_part) v.pool += r.read.pool_cells[pool_of(req.iclass)];
        return;
      end
      // a spill pop leaves the queue and its charge to the reads of its cells
      if (r.rel.qid == req.qid && queue_part && !r.rel.spill) begin
        v.onchip += n;
        if (r.rel.charge == CHG_MIN) v.minimum += n;
      end
      if (!rest_part) return;
      if (r.rel.charge == CHG_POOL && r.rel.pool == pool_t'(pool_of(req.iclass)) && !r.rel.spill)
        v.pool += n;
      if (r.rel.class_release && r.rel.iclass == req.iclass) begin
        v.hdrm += r.hdrm_part;
        v.shared += n - r.hdrm_part;
      end
      if (r.rel.desc) v.desc += 1;
    endfunction

    // the same for a refill or spill event
    function void unsee_rfe(ref view_t v, input adm_req_t req, input rel_rec_t r,
                            input bit queue_part, input bit rest_part);
      if (r.rfe.qid == req.qid && queue_part) begin
        case (r.rfe.kind)
          RFE_RESERVE: if (r.granted) v.onchip -= r.rfe.cells;
          RFE_COMMIT: v.onchip += r.rfe.cells;
          RFE_ABANDON: v.onchip += r.rfe.big;
          default: ;
        endcase
      end
      if (rest_part && r.rfe.kind == RFE_COMMIT) v.desc -= r.rfe.pkts;
    endfunction

    // spill flag: admitted lossy copy, spill on, O_q after its charge above SPILL_TH
    function exp_dec_t decide(adm_req_t req, view_t v, logic [15:0] random, qcfg_t qcfg);
      exp_dec_t d;
      d = decide_rules(req, v, random, qcfg);
      d.spill = d.admit && !d.lossless && spill_en && qcfg.spill_en &&
          v.onchip + longint'(req.cells) > longint'(qcfg.spill_th);
      return d;
    endfunction

    function exp_dec_t decide_rules(adm_req_t req, view_t v, logic [15:0] random, qcfg_t qcfg);
      exp_dec_t d;
      longint n;
      int k;
      int p;
      int q;
      bit ll;
      longint threshold;
      longint prob;
      bit mark;
      n = req.cells;
      k = req.iclass;
      p = pool_of(req.iclass);
      q = req.qid;
      ll = lossless[k];
      d.admit = 0;
      d.decision = DEC_DROP;
      d.reason = DROP_NONE;
      d.charge = CHG_POOL;
      d.pool = pool_t'(p);
      d.lossless = ll;
      d.spill = 0;
      mark = 0;

      if (v.desc >= longint'(NUM_DESC) - (ll ? 0 : desc_reserve)) begin
        d.reason = DROP_DESC;
        return d;
      end
      if (v.minimum < qcfg.min_cells) begin
        d.admit = 1;
        d.decision = DEC_ADMIT;
        d.charge = CHG_MIN;
        return d;
      end
      if (ll) begin
        if (v.shared < xoff_th[k] && v.pool + n <= pool_size[p]) d.charge = CHG_POOL;
        else if (v.hdrm + n <= hdrm_th[k]) d.charge = CHG_HDRM;
        else begin
          d.reason = DROP_HDRM;
          return d;
        end
      end else begin
        if (v.pool + n > pool_size[p]) begin
          d.reason = DROP_POOL;
          return d;
        end
        if (dyn_thresh) begin
          longint free_cells;
          int a;
          a = int'($signed(qcfg.alpha));
          free_cells = pool_size[p] - v.pool;
          threshold = (a >= 0) ? (free_cells << a) : (free_cells >> (-a));
        end else begin
          threshold = qcfg.limit_cells;
        end
        if (v.onchip + n > threshold) begin
          d.reason = DROP_THRESH;
          return d;
        end
      end
      if (qcfg.wred_en) begin
        int w;
        w = qcfg.wred_profile;
        if (v.onchip <= wred_min[w]) prob = 0;
        else if (v.onchip >= wred_max[w]) prob = 65536;
        else begin
          prob = (v.onchip - wred_min[w]) * wred_slope[w];
          if (prob > 65535) prob = 65535;
        end
        if (longint'(random) < prob) begin
          if (ecn_mode && req.ecn_capable) mark = 1;
          else if (!ll) begin
            d.reason = DROP_WRED;
            return d;
          end
        end
      end
      d.admit = 1;
      d.decision = mark ? DEC_MARK : DEC_ADMIT;
      return d;
    endfunction

    function void update_xoff(int k);
      if (!lossless[k]) xoff_state[k] = 0;
      else if (shared_used[k] >= xoff_th[k]) xoff_state[k] = 1;
      else if (shared_used[k] < xon_th[k]) xoff_state[k] = 0;
    endfunction

    // charges of one decision; returns whether the class was charged
    function bit charge(adm_req_t req, exp_dec_t d);
      bit class_charge;
      longint n;
      n = req.cells;
      class_charge = d.admit && (req.first_copy || !class_done);
      class_done = req.first_copy ? d.admit : (class_done || d.admit);
      if (!d.admit) return 0;
      onchip[req.qid] += n;
      if (d.charge == CHG_MIN) min_used[req.qid] += n;
      if (d.charge == CHG_POOL) pool_used[d.pool] += n;
      if (class_charge) begin
        if (d.charge == CHG_HDRM) hdrm_used[req.iclass] += n;
        else shared_used[req.iclass] += n;
      end
      desc_used += 1;
      update_xoff(req.iclass);
      return class_charge;
    endfunction

    // class release alone, headroom first; returns the headroom part
    function longint credit_class(iclass_t k, longint n);
      longint h;
      h = (hdrm_used[k] < n) ? hdrm_used[k] : n;
      hdrm_used[k] -= h;
      shared_used[k] -= n - h;
      update_xoff(k);
      return h;
    endfunction

    // releases, headroom first; returns the headroom part
    function longint credit(adm_rel_t r);
      longint n;
      longint h;
      n = r.cells;
      h = 0;
      if (!r.spill) begin
        onchip[r.qid] -= n;
        if (r.charge == CHG_MIN) min_used[r.qid] -= n;
        if (r.charge == CHG_POOL) pool_used[r.pool] -= n;
        if (r.charge == CHG_REFILL) refill_used -= n;
      end
      if (r.class_release) h = credit_class(r.iclass, n);
      if (r.desc) desc_used -= 1;
      if (r.spill) begin
        dram_q[r.qid] += n;
        dram_k[r.iclass] += n;
        dram_total += n;
      end
      settle_lost();
      return h;
    endfunction

    // cells of popped copies read by the spill engine for one block
    function void credit_read(spill_rel_t r);
      onchip[r.qid] -= r.cells;
      min_used[r.qid] -= r.min_cells;
      for (int p = 0; p < NUM_POOLS; p++) pool_used[p] -= r.pool_cells[p];
    endfunction

    // the class counts restart once no queue has cells in dram
    function void settle_lost();
      if (dram_lost && dram_total == 0) begin
        foreach (dram_k[k]) dram_k[k] = 0;
        dram_lost = 0;
      end
    endfunction

    // refill and spill events; returns the grant of a reservation
    function bit rfe_apply(rf_evt_t e, output longint dram_before);
      bit granted;
      longint limit;
      granted = 0;
      dram_before = dram_q[e.qid];
      case (e.kind)
        RFE_RESERVE: begin
          limit   = refill_size - (e.loan ? 0 : longint'(LANDING_RESERVE));
          granted = refill_used + longint'(e.cells) <= limit;
          if (granted) begin
            onchip[e.qid] += e.cells;
            refill_used += e.cells;
          end
        end
        RFE_COMMIT: begin
          onchip[e.qid] -= e.cells;
          refill_used -= e.cells;
          desc_used += e.pkts;
          dram_q[e.qid] -= e.landed;
          dram_total -= e.landed;
        end
        RFE_CLASS: begin
          dram_k[e.iclass] -= e.landed;
          if (dram_k[e.iclass] < 0) dram_k[e.iclass] = 0;
        end
        default: begin
          onchip[e.qid] -= e.big;
          refill_used -= e.big;
          dram_total -= dram_q[e.qid];
          dram_q[e.qid] = 0;
          dram_lost = 1;
        end
      endcase
      settle_lost();
      return granted;
    endfunction
  endclass

endpackage
