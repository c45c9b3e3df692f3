// ---------------------------------------------------------------------------
// sk_campaign.svh : random single-bit fault campaign
// ---------------------------------------------------------------------------
import "DPI-C" function int sk_flip_scan(
  input string scope,
  input string suffix
);
import "DPI-C" function int sk_flip_count();
import "DPI-C" function string sk_flip_name(input int index);
import "DPI-C" function int sk_flip_width(input int index);
import "DPI-C" function int sk_flip_bit(
  input int index,
  input int bit_index
);

// Site classes, in report order
typedef enum int {
  SK_FLIP_PE_PSUM,
  SK_FLIP_PE_PROD,
  SK_FLIP_PE_V0,
  SK_FLIP_PE_V,
  SK_FLIP_PE_W_ACTIVE,
  SK_FLIP_PE_W_SHADOW,
  SK_FLIP_PE_CONTROL,
  SK_FLIP_CHECKSUM,
  SK_FLIP_SKEW,
  SK_FLIP_DESKEW,
  SK_FLIP_ACC_STAGE,
  SK_FLIP_ARRAY_CHECK,
  SK_FLIP_XFORM_IN,
  SK_FLIP_XFORM_IN_CHECK,
  SK_FLIP_XFORM_WT,
  SK_FLIP_OUT_XFORM,
  SK_FLIP_OUT_CHECK,
  SK_FLIP_WALKER,
  SK_FLIP_DECODER,
  SK_FLIP_ROW_INDEX,
  SK_FLIP_RAM_ACT,
  SK_FLIP_RAM_V,
  SK_FLIP_RAM_GUEST_V,
  SK_FLIP_RAM_WT,
  SK_FLIP_RAM_LIST,
  SK_FLIP_RAM_ACC,
  SK_FLIP_RAM_STG
} sk_flip_class_e;

typedef enum int {
  SK_STAGE_FILL,
  SK_STAGE_ACC,
  SK_STAGE_DRAIN,
  SK_STAGE_LOAD
} sk_stage_e;

// The first five are counted; the last three are not part of the campaign
typedef enum int {
  SK_OUTCOME_CORRECTED,
  SK_OUTCOME_RECOVERED,
  SK_OUTCOME_STOPPED,
  SK_OUTCOME_HARMLESS,
  SK_OUTCOME_MISSED,
  SK_OUTCOME_UNRESOLVED,
  SK_OUTCOME_UNREAD,
  SK_OUTCOME_SPARE
} sk_outcome_e;

// ---------------------------------------------------------------------------
// One flip and what it caused
// ---------------------------------------------------------------------------
class sk_flip;
  int unsigned     id;
  string           layer_name;
  int              pass;
  int unsigned     chunk;
  int unsigned     layer_chunks;
  int unsigned     layer_groups;
  sk_flip_class_e  kind;
  sk_stage_e       stage;
  longint unsigned delay;

  // register site, or RAM word; array of a cluster site, else -1. A word
  // found through VPI has its RAM index, and with any_address it takes the
  // address of the write that fires it.
  int              reg_index          = -1;
  int              array              = -1;
  int              bit_index;
  sk_fault_site    word;
  int              ram_index          = -1;
  bit              any_address;
  int unsigned     write_target;
  int unsigned     writes_seen;
  bit              watching;
  bit              flip_next;

  // injection
  bit              fired;
  longint unsigned cycle;
  string           site;

  // effects
  bit              bad;
  int unsigned     reads;
  int unsigned     corrections;
  int unsigned     uncorrected_reads;
  int unsigned     detections;
  string           detection;
  int unsigned     wrong_bytes;
  int unsigned     repeat_bytes;
  int unsigned     missing_bytes;
  string           job_effect;
  bit              by_time;
  bit              rewound;
  int unsigned     foreign_reports;
  sk_outcome_e     outcome;

  function bit is_ram();
    return kind >= SK_FLIP_RAM_ACT;
  endfunction

  function bit missed();
    return wrong_bytes != 0 || repeat_bytes != 0 || missing_bytes != 0 || job_effect != "";
  endfunction

  function string effect();
    string text = "";
    if (wrong_bytes != 0) text = {text, $sformatf("%0d output bytes wrong; ", wrong_bytes)};
    if (missing_bytes != 0)
      text = {text, $sformatf("%0d output bytes never written; ", missing_bytes)};
    if (repeat_bytes != 0)
      text = {text, $sformatf("%0d output bytes written twice; ", repeat_bytes)};
    if (job_effect != "") text = {text, job_effect, "; "};
    if (detections != 0) text = {text, $sformatf("logged %s; ", detection)};
    if (foreign_reports != 0)
      text = {text, $sformatf("%0d reports naming another unit; ", foreign_reports)};
    if (is_ram())
      text = {
        text,
        $sformatf(
            "%0d reads, %0d corrected, %0d not corrected; ", reads, corrections, uncorrected_reads
        )
      };
    if (by_time) text = {text, "charged by time; "};
    return (text == "") ? "no report, output exact" : text.substr(0, text.len() - 3);
  endfunction
endclass

typedef class sk_sparse_campaign;

// ---------------------------------------------------------------------------
// Campaign
// ---------------------------------------------------------------------------
class sk_campaign extends sk_tests;
  typedef struct {
    longint unsigned cycle;
    int unsigned     tile_y;
    int unsigned     tile_x;
    int unsigned     source;
    int unsigned     kind;
    int unsigned     syndrome;
    int              last_filled;
  } sk_log_push_t;

  typedef struct {
    sk_flip          flip;
    longint unsigned cycle;
  } sk_read_t;

  typedef struct {
    int unsigned act_half;
    int unsigned v_half;
    int unsigned ntiles;
    int unsigned cb0;
    int unsigned ncb;
    int unsigned region_ty0;
    int unsigned region_tx0;
    bit [95:0]   tile_y;
    bit [95:0]   tile_x;
  } sk_fill_t;

  localparam int unsigned Classes = 27;
  localparam int unsigned FlipTarget = 2000;
  localparam int unsigned Conv1FlipTarget = 300;
  localparam int unsigned TargetJobs = 2;
  localparam int unsigned CorrectionWindow = 12;

  // Aim of a flip, in cycles. A V fill flip starts after the input
  // transform's depth, so that the last windows of the fill before have
  // left it. An array flip is delayed by its PE's skew, and a flip on the
  // weight path ends before the rows of the next pass are transformed. A
  // flip fires only within FireSlack cycles of its aim.
  localparam int unsigned FillDepth = 10;
  localparam int unsigned ArraySkew = 16;
  localparam int unsigned CheckSkew = 24;
  localparam int unsigned WeightLead = 8 + 4;  // 8-cycle block and the weight transform
  localparam int unsigned FireSlack = 2;

  // Log sources and kinds, as in the register map
  localparam int unsigned Arrays = 16;
  localparam int unsigned SrcActRam = 16;
  localparam int unsigned SrcVRam = 17;
  localparam int unsigned SrcWtRam = 18;
  localparam int unsigned SrcAccRam = 19;
  localparam int unsigned SrcStgRam = 20;
  localparam int unsigned SrcListRam = 27;
  localparam int unsigned SrcInXform = 22;
  localparam int unsigned SrcOutXform = 23;
  localparam int unsigned SrcAccTag = 25;
  localparam int unsigned SrcSeq = 26;
  localparam int unsigned KindLane = 0;
  localparam int unsigned KindVpar = 1;
  localparam int unsigned KindCount = 4;

  // Share of the flips per site class, in percent: array registers 50,
  // transform pipelines and their checks 25, RAM words 25. Inside a class
  // every bit of every register is equally likely; a RAM flip takes a random
  // bit of a random word that the pass reads after the flip.
  virtual function int unsigned class_share(int kind);
    case (kind)
      SK_FLIP_PE_PSUM:        return 8;
      SK_FLIP_PE_PROD:        return 5;
      SK_FLIP_PE_V0:          return 4;
      SK_FLIP_PE_V:           return 5;
      SK_FLIP_PE_W_ACTIVE:    return 5;
      SK_FLIP_PE_W_SHADOW:    return 4;
      SK_FLIP_PE_CONTROL:     return 3;
      SK_FLIP_CHECKSUM:       return 4;
      SK_FLIP_SKEW:           return 3;
      SK_FLIP_DESKEW:         return 3;
      SK_FLIP_ACC_STAGE:      return 4;
      SK_FLIP_ARRAY_CHECK:    return 2;
      SK_FLIP_XFORM_IN:       return 7;
      SK_FLIP_XFORM_IN_CHECK: return 3;
      SK_FLIP_XFORM_WT:       return 4;
      SK_FLIP_ROW_INDEX:      return 2;
      SK_FLIP_OUT_XFORM:      return 5;
      SK_FLIP_OUT_CHECK:      return 4;
      SK_FLIP_RAM_ACT:        return 5;
      SK_FLIP_RAM_V:          return 5;
      SK_FLIP_RAM_WT:         return 5;
      SK_FLIP_RAM_ACC:        return 5;
      SK_FLIP_RAM_STG:        return 5;
      default:                return 0;
    endcase
  endfunction

  static function string class_name(int kind);
    case (kind)
      SK_FLIP_PE_PSUM:        return "PE partial sum";
      SK_FLIP_PE_PROD:        return "PE product";
      SK_FLIP_PE_V0:          return "PE V, column 0";
      SK_FLIP_PE_V:           return "PE V, columns 1-8";
      SK_FLIP_PE_W_ACTIVE:    return "PE active weight";
      SK_FLIP_PE_W_SHADOW:    return "PE shadow weight";
      SK_FLIP_PE_CONTROL:     return "PE valid and swap";
      SK_FLIP_CHECKSUM:       return "checksum column";
      SK_FLIP_SKEW:           return "skew and weight delay";
      SK_FLIP_DESKEW:         return "deskew";
      SK_FLIP_ACC_STAGE:      return "accumulate stage";
      SK_FLIP_ARRAY_CHECK:    return "array checks";
      SK_FLIP_XFORM_IN:       return "input transform";
      SK_FLIP_XFORM_IN_CHECK: return "input sum check";
      SK_FLIP_XFORM_WT:       return "weight transform";
      SK_FLIP_OUT_XFORM:      return "output transform";
      SK_FLIP_OUT_CHECK:      return "output checks";
      SK_FLIP_WALKER:         return "list walkers";
      SK_FLIP_DECODER:        return "sparse decoder";
      SK_FLIP_ROW_INDEX:      return "row index and parity";
      SK_FLIP_RAM_ACT:        return "activation RAM";
      SK_FLIP_RAM_V:          return "V RAM";
      SK_FLIP_RAM_GUEST_V:    return "guest V RAM";
      SK_FLIP_RAM_WT:         return "weight RAM";
      SK_FLIP_RAM_LIST:       return "block list RAM";
      SK_FLIP_RAM_ACC:        return "accumulator RAM";
      default:                return "staging RAM";
    endcase
  endfunction

  // register sites per class
  int              class_regs        [Classes] [$];
  longint unsigned class_ends        [Classes] [$];
  longint unsigned class_bits        [Classes];

  // run: the 3x3 campaign or its 1x1 slice
  string           run_name          = "fault_campaign";
  int unsigned     flip_target       = FlipTarget;
  bit              conv1;

  // totals
  sk_flip          counted           [      $];
  int unsigned     tally             [Classes] [8];
  int unsigned     not_counted       [      8];
  int unsigned     class_left        [Classes] [8];
  int unsigned     class_unfired     [Classes];
  int unsigned     jobs;
  int unsigned     flip_serial;
  int unsigned     stray_corrections;
  longint unsigned campaign_cycles;

  // layers of the draw
  int unsigned     chunk_jobs;
  int unsigned     group_jobs;
  int unsigned     most_chunks;
  int unsigned     most_groups;

  // state of the job in progress
  sk_layer         job;
  sk_pass_t        job_passes        [      $];
  int              job_pass_of       [     ];
  int unsigned     job_tiles_x;
  int unsigned     job_tiles;
  int unsigned     job_group_kbs;
  int unsigned     job_groups;
  int unsigned     job_chunks;
  sk_flip          job_flips         [      $];
  sk_flip          pass_flip         [     ];
  bit              watch_on;
  bit              watch_running;
  longint unsigned last_detection;
  longint unsigned fill_start        [     ];
  longint unsigned acc_start         [     ];
  longint unsigned drain_start       [     ];
  sk_fill_t        fills             [     ];
  int unsigned     aim_serial        [     ];
  int unsigned     fill_serial;
  int unsigned     fill_mismatches;
  int unsigned     acc_half          [     ];
  int unsigned     drain_stg_half    [     ];
  int              last_filled;
  int unsigned     acc_next;
  int unsigned     drain_next;
  bit              in_acc;
  int unsigned     weight_half;
  sk_log_push_t    pushes            [      $];
  sk_read_t        pending_reads     [      $];
  longint unsigned corr_seen;
  bit              quiet;
  longint unsigned last_drain;
  longint unsigned load_start;

  function new(sk_env environment);
    super.new(environment);
  endfunction

  static task dispatch(sk_env environment, string name, output bit found);
    sk_campaign campaign;
    found = name == "fault_campaign" || name == "conv1_campaign" || name == "sparse_campaign";
    if (!found) return;
    if (name == "sparse_campaign") begin
      sk_sparse_campaign sparse = new(environment);
      sparse.sparse_campaign();
      return;
    end
    campaign = new(environment);
    if (name == "conv1_campaign") begin
      campaign.run_name    = name;
      campaign.flip_target = Conv1FlipTarget;
      campaign.conv1       = 1'b1;
    end
    campaign.fault_campaign();
  endtask

  // -------------------------------------------------------------------------
  // Register sites
  // -------------------------------------------------------------------------
  static function int find(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return i;
    end
    return -1;
  endfunction

  // Index in the brackets after key, as in g_col[3]
  static function int index_after(string text, string key);
    int at = find(text, {key, "["});
    int value = 0;
    if (at < 0) return -1;
    for (int i = at + key.len() + 1; i < text.len() && text[i] != "]"; i++)
    value = value * 10 + int'(text[i] - "0");
    return value;
  endfunction

  static function string leaf(string text);
    for (int i = text.len() - 1; i >= 0; i--) begin
      if (text[i] == ".") return text.substr(i + 1, text.len() - 1);
    end
    return text;
  endfunction

  virtual function sk_flip_class_e cluster_class(string name);
    string reg_name = leaf(name);
    int    col = index_after(name, "g_col");

    if (find(name, ".u_pe.") >= 0) begin
      if (reg_name == "v_reg") return (col == 0) ? SK_FLIP_PE_V0 : SK_FLIP_PE_V;
      if (reg_name == "v_valid_reg" || reg_name == "v_swap_reg") return SK_FLIP_PE_CONTROL;
      if (col == 8) return SK_FLIP_CHECKSUM;
      if (reg_name == "psum_reg") return SK_FLIP_PE_PSUM;
      if (reg_name == "prod_reg") return SK_FLIP_PE_PROD;
      if (reg_name == "w_active_reg") return SK_FLIP_PE_W_ACTIVE;
      return SK_FLIP_PE_W_SHADOW;
    end
    if (find(name, ".u_acc_stage.") >= 0) return SK_FLIP_ACC_STAGE;
    if (find(name, "g_deskew") >= 0) return SK_FLIP_DESKEW;
    if (find(name, "g_parity") >= 0 || find(name, "err_") >= 0) return SK_FLIP_ARRAY_CHECK;
    if (find(name, ".u_array.") >= 0) return SK_FLIP_SKEW;
    return SK_FLIP_ACC_STAGE;
  endfunction

  // Row index of a weight row and its parity, from the weight transform's
  // row tag or the list walker to the column where the row is loaded
  virtual function bit row_index_site(string name);
    string reg_name = leaf(name);
    if (find(reg_name, "ipar") >= 0 || find(reg_name, "qpar") >= 0) return 1;
    if (find(name, ".u_walk.") >= 0)
      return find(reg_name, "rowa_idx") == 0 || find(reg_name, "rowb_idx") == 0
          || find(reg_name, "st_q_reg") == 0 || find(reg_name, "rd_q_reg") == 0;
    if (find(name, ".u_array.") >= 0 && find(name, ".u_pe.") < 0)
      return find(reg_name, "load_idx") == 0 || find(reg_name, "ridx") == 0;
    if (find(name, ".u_wt.") >= 0) return find(reg_name, "tag") >= 0;
    return 0;
  endfunction

  function void add_site(sk_flip_class_e kind, int index);
    class_bits[kind] += longint'(sk_flip_width(index));
    class_regs[kind].push_back(index);
    class_ends[kind].push_back(class_bits[kind]);
  endfunction

  // Lists every register of the target units through VPI and sorts it into
  // its class; a unit without registers fails the campaign
  virtual function bit scan_sites();
    string scopes[5] = '{
        "sk_tb_top.u_dut.u_cluster",
        "sk_tb_top.u_dut.u_xform.u_in",
        "sk_tb_top.u_dut.u_xform.u_wt",
        "sk_tb_top.u_dut.u_out.u_xform",
        "sk_tb_top.u_dut.u_out.u_check"
    };

    foreach (scopes[s]) begin
      int first = sk_flip_scan(scopes[s], "_reg");
      int last = sk_flip_count();
      if (first < 0 || last == first) begin
        sk_report::fail($sformatf("campaign: no public registers under %s", scopes[s]));
        return 0;
      end
      for (int index = first; index < last; index++) begin
        string name = sk_flip_name(index);
        if (row_index_site(name)) begin
          add_site(SK_FLIP_ROW_INDEX, index);
          continue;
        end
        case (s)
          0: add_site(cluster_class(name), index);
          1:
          add_site((find(leaf(name), "sum") >= 0 || find(leaf(name), "xf_err"
                   ) >= 0) ? SK_FLIP_XFORM_IN_CHECK : SK_FLIP_XFORM_IN, index);
          2: add_site(SK_FLIP_XFORM_WT, index);
          3: add_site(SK_FLIP_OUT_XFORM, index);
          default: add_site(SK_FLIP_OUT_CHECK, index);
        endcase
      end
    end

    // +SITES lists every register with its class
    for (int kind = 0; kind < int'(SK_FLIP_RAM_ACT); kind++) begin
      if (class_share(kind) == 0) continue;
      sk_report::note($sformatf(
                      "campaign: %-22s %5d registers, %7d bits",
                      class_name(
                          kind
                      ),
                      class_regs[kind].size(),
                      class_bits[kind]
                      ));
      if ($test$plusargs("SITES"))
        foreach (class_regs[kind][i])
        $display(
            "  site %s: %s (%0d bits)",
            class_name(
                kind
            ),
            sk_flip_name(
                class_regs[kind][i]
            ),
            sk_flip_width(
                class_regs[kind][i]
            )
        );
    end
    for (int kind = 0; kind < int'(SK_FLIP_RAM_ACT); kind++) begin
      if (class_share(kind) != 0 && class_bits[kind] == 0) begin
        sk_report::fail($sformatf("campaign: no register in class %s", class_name(kind)));
        return 0;
      end
    end
    return 1;
  endfunction

  // Position of a cluster site, from its g_array index
  virtual function void place_site(sk_flip flip);
    if (find(flip.site, "u_cluster.") >= 0) flip.array = index_after(flip.site, "g_array");
  endfunction

  function void pick_register(sk_flip flip);
    longint unsigned target = {$urandom, $urandom} % class_bits[flip.kind];
    int              low = 0;
    int              high = class_regs[flip.kind].size() - 1;
    longint unsigned start;

    while (low < high) begin
      int middle = (low + high) / 2;
      if (class_ends[flip.kind][middle] > target) high = middle;
      else low = middle + 1;
    end
    start = (low == 0) ? 0 : class_ends[flip.kind][low-1];
    flip.reg_index = class_regs[flip.kind][low];
    flip.bit_index = int'(target - start);
    flip.site = sk_flip_name(flip.reg_index);
    place_site(flip);
  endfunction

  // -------------------------------------------------------------------------
  // Flip plan
  // -------------------------------------------------------------------------
  virtual function sk_stage_e stage_of(sk_flip_class_e kind);
    case (kind)
      SK_FLIP_XFORM_IN, SK_FLIP_XFORM_IN_CHECK, SK_FLIP_RAM_ACT, SK_FLIP_RAM_V:
      return SK_STAGE_FILL;
      SK_FLIP_OUT_XFORM, SK_FLIP_OUT_CHECK, SK_FLIP_RAM_STG: return SK_STAGE_DRAIN;
      default: return SK_STAGE_ACC;
    endcase
  endfunction

  function sk_flip_class_e draw_class();
    int unsigned pick = $urandom_range(0, 99);
    for (int kind = 0; kind < Classes; kind++) begin
      if (pick < class_share(kind)) return sk_flip_class_e'(kind);
      pick -= class_share(kind);
    end
    return SK_FLIP_PE_PSUM;
  endfunction

  static function bit weight_path(sk_flip flip);
    return flip.kind == SK_FLIP_XFORM_WT || flip.kind == SK_FLIP_PE_W_SHADOW
        || find(flip.site, "g_wcol") >= 0
        || (flip.kind == SK_FLIP_ROW_INDEX && find(flip.site, "u_walk") < 0);
  endfunction

  // Cycles from the start of the stage to the pass's own data at the site
  function longint unsigned site_skew(sk_flip flip);
    int row = index_after(flip.site, "g_row");
    int col = index_after(flip.site, "g_col");
    if (flip.stage == SK_STAGE_FILL) return FillDepth;
    if (flip.stage != SK_STAGE_ACC || flip.is_ram() || weight_path(flip)) return 0;
    if (row >= 0 && col >= 0) return longint'(row + col + 1);
    if (find(flip.site, "g_skew") >= 0) return longint'(index_after(flip.site, "g_skew"));
    if (find(flip.site, "g_deskew") >= 0) return ArraySkew;
    if (flip.kind == SK_FLIP_ACC_STAGE || flip.kind == SK_FLIP_ARRAY_CHECK) return CheckSkew;
    return 0;
  endfunction

  // Cycles after the start of its stage at which the pass's flip falls,
  // drawn over the span in which the site holds the pass's own data. A
  // weight path flip needs a pass of two blocks or more, because the rows of
  // a pass's first block are transformed during the pass before; 0 means
  // that it cannot be aimed.
  virtual function longint unsigned draw_delay(sk_flip flip, sk_pass_t pass, output bit aimed);
    longint unsigned ncb = job.cb_count;
    longint unsigned nkb = pass.nkb;
    longint unsigned ntiles = pass.ntiles;
    longint unsigned blocks = nkb * ncb;
    int unsigned     chunk_cb0;
    int unsigned     chunk_cbs;
    aimed = 1;
    chunk_span(flip.chunk, chunk_cb0, chunk_cbs);
    case (flip.kind)
      SK_FLIP_RAM_ACT, SK_FLIP_RAM_V, SK_FLIP_RAM_ACC, SK_FLIP_RAM_STG: return 0;
      default: ;
    endcase
    case (flip.stage)
      SK_STAGE_FILL: return site_skew(flip) + $urandom_range(0, int'(ntiles * chunk_cbs - 1));
      SK_STAGE_ACC: begin
        if (weight_path(flip)) begin
          if (8 * (blocks - 1) <= WeightLead) begin
            aimed = 0;
            return 0;
          end
          return $urandom_range(0, int'(8 * (blocks - 1) - WeightLead - 1));
        end
        return site_skew(flip) + $urandom_range(0, int'(8 * blocks - 1));
      end
      default: return $urandom_range(0, int'(((job.op == 2) ? 8 : 3) * ntiles * nkb + 20));
    endcase
  endfunction

  // One flip per pass. A class that cannot be aimed at a short pass is
  // drawn again. A V fill flip is aimed at one chunk of its pass.
  virtual function void plan_job();
    job_flips.delete();
    pass_flip = new[job_passes.size()];
    for (int p = 0; p < job_passes.size(); p++) begin
      sk_flip flip = new_flip(p);
      bit     aimed = 0;
      while (!aimed) begin
        flip.kind  = draw_class();
        flip.stage = stage_of(flip.kind);
        if (!flip.is_ram()) pick_register(flip);
        flip.delay = draw_delay(flip, job_passes[p], aimed);
      end
      pass_flip[p] = flip;
      job_flips.push_back(flip);
    end
  endfunction

  function sk_flip new_flip(int pass);
    sk_flip flip = new();
    flip.id           = ++flip_serial;
    flip.layer_name   = job.name;
    flip.pass         = pass;
    flip.chunk        = $urandom_range(0, job_chunks - 1);
    flip.layer_chunks = job_chunks;
    flip.layer_groups = job_groups;
    return flip;
  endfunction

  // -------------------------------------------------------------------------
  // RAM words
  // -------------------------------------------------------------------------
  // Activation word of one pixel of one of the pass's tile windows, in the
  // bank and address of the bank mapping
  function sk_fault_site act_word(sk_fill_t fill);
    int unsigned width;
    int unsigned height;
    int unsigned bank_cols;
    int          pad = (job.op == 1) ? 1 : 0;
    int          side = int'(tile_pixels(job));

    layer_region(job, width, height, bank_cols);
    for (int attempt = 0; attempt < 64; attempt++) begin
      int unsigned slot = $urandom_range(0, fill.ntiles - 1);
      int          ty = int'(fill.tile_y[12*slot+:12]);
      int          tx = int'(fill.tile_x[12*slot+:12]);
      int          iy = side * ty - pad + $urandom_range(0, 3);
      int          ix = side * tx - pad + $urandom_range(0, 3);
      int          ly = iy - (side * int'(fill.region_ty0) - pad);
      int          lx = ix - (side * int'(fill.region_tx0) - pad);
      int          cb = int'(fill.cb0) + $urandom_range(0, fill.ncb - 1);
      int          bank;
      int          addr;
      if (iy < 0 || ix < 0 || iy >= int'(job.h) || ix >= int'(job.w)) continue;
      bank = 4 * (ly % 4) + ((lx + cb) % 4);
      addr = ((ly / 4) * int'(bank_cols) + lx / 4) * int'(job.cb_count) + cb;
      return sk_fault::ram_word(SK_SITE_ACT, bank, int'(fill.act_half), addr, '{0});
    end
    return null;
  endfunction

  // Picks the word of a RAM flip when its pass reaches the stage
  virtual function void place_word(sk_flip flip);
    sk_pass_t    pass = job_passes[flip.pass];
    int unsigned slot = $urandom_range(0, pass.ntiles - 1);
    int unsigned kb = $urandom_range(0, pass.nkb - 1);
    int unsigned array = $urandom_range(0, 15);
    int unsigned width;

    case (flip.kind)
      SK_FLIP_RAM_ACT: begin
        flip.word = act_word(fills[flip.pass]);
        width = 72;
      end
      SK_FLIP_RAM_V: begin
        flip.word = sk_fault::ram_word(
            SK_SITE_V,
            array,
            int'(fills[flip.pass].v_half),
            int'($urandom_range(
                0, fills[flip.pass].ncb - 1
            ) * 8 + slot),
            '{0}
        );
        flip.write_target = 1;
        width = 104;
      end
      SK_FLIP_RAM_WT: begin
        flip.word = sk_fault::ram_word(
            SK_SITE_WT,
            0,
            int'(weight_half),
            int'($urandom_range(
                0, pass.nkb * job.cb_count * 8 - 1
            )),
            '{0}
        );
        width = 648;
      end
      SK_FLIP_RAM_ACC: begin
        flip.word = sk_fault::ram_word(SK_SITE_ACC, array, int'(acc_half[flip.pass]),
                                       int'(slot * 8 + kb), '{0});
        flip.write_target = $urandom_range(1, job.cb_count);
        width = 365;
      end
      default: begin
        // a 1x1 (slot, kb) fills four staging words, one per tile row
        int unsigned word = (job.op == 2) ? (slot * 8 + kb) * 4 + $urandom_range(0, 3)
                                          : slot * 8 + kb;
        flip.word = sk_fault::ram_word(SK_SITE_STG, 0, int'(drain_stg_half[flip.pass]),
                                       int'(word), '{0});
        flip.write_target = 1;
        width = 288;
      end
    endcase
    if (flip.word == null) return;
    flip.bit_index = $urandom_range(0, width - 1);
    flip.word.bits = '{flip.bit_index};
    flip.site = flip.word.describe();
  endfunction

  // -------------------------------------------------------------------------
  // Monitor of one job
  // -------------------------------------------------------------------------
  // Stage starts by pass; 0 until the stage has started
  function void clear_job_watch();
    fill_start     = new[job_passes.size()];
    acc_start      = new[job_passes.size()];
    drain_start    = new[job_passes.size()];
    fills          = new[job_passes.size()];
    aim_serial     = new[job_passes.size()];
    fill_serial    = 0;
    acc_half       = new[job_passes.size()];
    drain_stg_half = new[job_passes.size()];
    pushes.delete();
    pending_reads.delete();
    last_filled    = -1;
    acc_next       = 0;
    drain_next     = 0;
    in_acc         = 0;
    last_detection = 0;
    weight_half    = 0;
    corr_seen      = 0;
    quiet          = 0;
    last_drain     = 0;
    load_start     = 0;
  endfunction

  // Interface events at the top level, sampled on the falling edge for the
  // rising edge that follows. Passes enter every stage in loop order, and a
  // retry reruns them from chunk 0 of the commit point. A first chunk of a
  // pass that was filled before marks the rewind, and the accumulate and
  // drain starts that follow belong to that pass and the ones after it. A
  // V fill flip starts from the fill of its own chunk.
  virtual function void sample_events();
    if (sk_tb_top.u_dut.vf_valid && sk_tb_top.u_dut.vf_ready) begin
      sk_fill_t fill;
      int       pass;
      int       chunk;
      fill.act_half   = sk_tb_top.u_dut.vf_act_half;
      fill.v_half     = sk_tb_top.u_dut.vf_v_half;
      fill.ntiles     = sk_tb_top.u_dut.vf_ntiles;
      fill.cb0        = sk_tb_top.u_dut.vf_cb0;
      fill.ncb        = sk_tb_top.u_dut.vf_ncb;
      fill.region_ty0 = sk_tb_top.u_dut.vf_reg_ty0;
      fill.region_tx0 = sk_tb_top.u_dut.vf_reg_tx0;
      fill.tile_y     = sk_tb_top.u_dut.vf_tile_y;
      fill.tile_x     = sk_tb_top.u_dut.vf_tile_x;
      pass            = fill_pass();
      chunk           = chunk_of(fill.cb0);
      if (pass < 0 || chunk < 0 || !fill_fits(pass, chunk, fill)) begin
        if (fill_mismatches < 8)
          sk_report::note($sformatf(
                          "campaign: %s V fill of %0d tiles from tile (y %0d, x %0d), cbs %0d+%0d, pass %0d",
                          job.name, fill.ntiles, fill.tile_y[11:0], fill.tile_x[11:0], fill.cb0,
                          fill.ncb, pass));
        fill_mismatches++;
      end
      if (pass >= 0) begin
        if (fill.cb0 == 0 && pass <= last_filled) begin
          acc_next   = pass;
          drain_next = pass;
          in_acc     = 0;
          foreach (job_flips[i])
          if (job_flips[i].fired && job_flips[i].pass >= pass) job_flips[i].rewound = 1;
        end
        last_filled = pass;
        if (pass_flip[pass] == null || chunk == int'(pass_flip[pass].chunk)) begin
          fills[pass]      = fill;
          fill_start[pass] = env.sys.cycle;
          aim_serial[pass] = fill_serial;
        end
      end
      fill_serial++;
    end
    if (sk_tb_top.u_dut.wt_rd_en) weight_half = sk_tb_top.u_dut.wt_rd_half;
    if (sk_tb_top.u_dut.cl_in_valid) begin
      if (!in_acc && acc_next < acc_start.size()) begin
        acc_start[acc_next] = env.sys.cycle;
        acc_half[acc_next]  = sk_tb_top.u_dut.cl_in_acc_half;
        acc_next++;
      end
      in_acc = !sk_tb_top.u_dut.cl_in_last;
    end
    if (sk_tb_top.u_dut.dr_valid && sk_tb_top.u_dut.dr_ready && drain_next < drain_start.size())
    begin
      drain_start[drain_next]    = env.sys.cycle;
      drain_stg_half[drain_next] = sk_tb_top.u_dut.dr_stg_half;
      drain_next++;
    end
    if (sk_tb_top.u_dut.log_valid) begin
      sk_log_push_t push;
      push.cycle       = env.sys.cycle;
      push.tile_y      = sk_tb_top.u_dut.log_tile_y;
      push.tile_x      = sk_tb_top.u_dut.log_tile_x;
      push.source      = sk_tb_top.u_dut.log_src;
      push.kind        = sk_tb_top.u_dut.log_kind;
      push.syndrome    = sk_tb_top.u_dut.log_syndrome;
      push.last_filled = last_filled;
      pushes.push_back(push);
      last_detection = env.sys.cycle;
      quiet          = 1;
    end
    if (sk_tb_top.u_dut.dr_valid && sk_tb_top.u_dut.dr_ready) last_drain = env.sys.cycle;
    if (quiet && sk_tb_top.u_dut.dr_done && last_drain > last_detection) quiet = 0;
  endfunction

  // A stage that started before the latest detection does not count,
  // because the recovery abandons it
  function bit stage_started(sk_flip flip, output longint unsigned start);
    case (flip.stage)
      SK_STAGE_FILL:  start = fill_start[flip.pass];
      SK_STAGE_ACC:   start = acc_start[flip.pass];
      SK_STAGE_DRAIN: start = drain_start[flip.pass];
      default:        start = load_start;
    endcase
    return start != 0 && start > last_detection;
  endfunction

  task fire(sk_flip flip);
    flip.fired = 1;
    flip.cycle = env.sys.cycle;
    if (flip.is_ram()) begin
      flip_word(flip);
      flip.bad = 1;
    end else if (sk_flip_bit(flip.reg_index, flip.bit_index) < 0) begin
      sk_report::fail($sformatf(
                      "campaign: VPI refused a flip of %s bit %0d", flip.site, flip.bit_index));
    end
  endtask

  // Flips that fall due, and RAM words waiting for their write. A detection
  // puts back every flip that has not fired, and no flip fires until a
  // drain started after the detection has ended. Drains run in pass order,
  // so the failed pass has then been drained again and its rerun met no new
  // flip. A flip that misses its aim waits for its stage to start again.
  // A V fill flip fires early when the next fill (chunk) is taken, before
  // its windows enter the transform.
  task inject();
    foreach (job_flips[i]) begin
      sk_flip          flip = job_flips[i];
      longint unsigned start;
      bit              rd;
      bit              wr;
      int              raddr;
      int              waddr;

      if (flip.flip_next) begin
        flip.flip_next = 0;
        fire(flip);
      end
      if (flip.fired) continue;
      if (last_detection == env.sys.cycle || quiet) begin
        flip.watching    = 0;
        flip.writes_seen = 0;
        flip.word        = null;
        continue;
      end

      if (flip.watching) begin
        word_access(flip, rd, wr, raddr, waddr);
        if (wr && (flip.any_address || waddr == flip.word.addr)
            && ++flip.writes_seen == flip.write_target) begin
          if (flip.any_address) begin
            flip.word.addr = waddr;
            flip.site      = flip.word.describe();
          end
          flip.flip_next = 1;
        end
        continue;
      end
      if (flip.word != null || !stage_started(flip, start)) continue;
      if (env.sys.cycle > start + flip.delay + FireSlack || !may_fire(flip)) continue;
      if (env.sys.cycle < start + flip.delay
          && !(flip.stage == SK_STAGE_FILL && fill_serial > aim_serial[flip.pass] + 1))
        continue;

      if (flip.is_ram()) begin
        place_word(flip);
        if (flip.word == null) continue;
        if (flip.write_target != 0) flip.watching = 1;
        else fire(flip);
      end else begin
        fire(flip);
      end
    end
  endtask

  // Every read of a flipped word expects one correction; a write ends the
  // flip
  function void watch_words();
    foreach (job_flips[i]) begin
      sk_flip   flip = job_flips[i];
      bit       rd;
      bit       wr;
      int       raddr;
      int       waddr;
      sk_read_t read;

      if (!flip.bad) continue;
      word_access(flip, rd, wr, raddr, waddr);
      if (rd && raddr == flip.word.addr) begin
        flip.reads++;
        read.flip  = flip;
        read.cycle = env.sys.cycle;
        pending_reads.push_back(read);
      end
      if (wr && waddr == flip.word.addr) flip.bad = 0;
    end
  endfunction

  function void match_corrections();
    int unsigned count = sk_tb_top.u_dut.corr_inc;
    corr_seen += count;
    while (pending_reads.size() != 0
           && (count != 0 || env.sys.cycle - pending_reads[0].cycle > CorrectionWindow)) begin
      sk_read_t read = pending_reads.pop_front();
      if (env.sys.cycle - read.cycle > CorrectionWindow) begin
        read.flip.uncorrected_reads++;
      end else begin
        read.flip.corrections++;
        count--;
      end
    end
    stray_corrections += count;
  endfunction

  task watch_job();
    watch_running = 1;
    while (watch_on) begin
      @(negedge env.sys.clk);
      sample_events();
      inject();
      watch_words();
      match_corrections();
    end
    watch_running = 0;
  endtask

  // -------------------------------------------------------------------------
  // Attribution
  // -------------------------------------------------------------------------
  // Pass of a tile in k-group group
  function int pass_of(int unsigned tile_y, int unsigned tile_x, int unsigned group);
    int unsigned index = group * job_tiles + tile_y * job_tiles_x + tile_x;
    if (tile_x >= job_tiles_x || group >= job_groups || index >= job_pass_of.size()) return -1;
    return job_pass_of[index];
  endfunction

  // The V fill command names no pass, and its tiles are those of one pass
  // in every k-group. The pass is taken from the sequencer's V fill pointer,
  // which counts passes from the job start modulo 32, and the command is
  // then checked against that pass's tiles and chunk.
  function int fill_pass();
    int pointer = int'(sk_tb_top.u_dut.u_seq.u_pass.vf_ptr_reg);
    int next = last_filled + 1;
    int pass = next - ((next - pointer) & 31);
    return (pass < 0 || pass >= job_passes.size()) ? -1 : pass;
  endfunction

  // First cb and cb count of a chunk: ceil(CB / 8) chunks whose sizes
  // differ by at most one cb, the larger ones first
  virtual function void chunk_span(int unsigned chunk, output int unsigned cb0,
                                   output int unsigned ncb);
    int unsigned size = job.cb_count / job_chunks;
    int unsigned bigger = job.cb_count - size * job_chunks;
    cb0 = chunk * size + ((chunk < bigger) ? chunk : bigger);
    ncb = size + ((chunk < bigger) ? 1 : 0);
  endfunction

  function int chunk_of(int unsigned cb0);
    for (int unsigned chunk = 0; chunk < job_chunks; chunk++) begin
      int unsigned first;
      int unsigned count;
      chunk_span(chunk, first, count);
      if (first == cb0) return int'(chunk);
    end
    return -1;
  endfunction

  function bit fill_fits(int pass, int chunk, sk_fill_t fill);
    int unsigned cb0;
    int unsigned ncb;
    chunk_span(chunk, cb0, ncb);
    if (fill.ncb != ncb || fill.ntiles != job_passes[pass].ntiles) return 0;
    for (int unsigned slot = 0; slot < fill.ntiles; slot++) begin
      if (fill.tile_y[12*slot+:12] != job_passes[pass].ty[slot]
          || fill.tile_x[12*slot+:12] != job_passes[pass].tx[slot])
        return 0;
    end
    return 1;
  endfunction

  // Sources that can name a flipped site: the RAM's own source, the array
  // of a cluster site or the accumulate address check, the input transform
  // or a V parity fail, the lane relation of any array for the weight
  // transform, and the output transform or a drained position for the
  // output unit. The sequencer's progress bound names no unit and is taken
  // for any site.
  virtual function bit site_fits(sk_flip flip, int unsigned source, int unsigned kind);
    bit any_array = source < Arrays;
    if (source == SrcSeq) return 1;
    case (flip.kind)
      SK_FLIP_RAM_ACT: return source == SrcActRam;
      SK_FLIP_RAM_V:   return source == SrcVRam;
      SK_FLIP_RAM_WT:  return source == SrcWtRam;
      SK_FLIP_RAM_ACC: return source == SrcAccRam;
      SK_FLIP_RAM_STG: return source == SrcStgRam;
      SK_FLIP_XFORM_IN, SK_FLIP_XFORM_IN_CHECK:
      return source == SrcInXform || (any_array && kind == KindVpar);
      SK_FLIP_XFORM_WT: return any_array && kind == KindLane;
      SK_FLIP_OUT_XFORM: return source == SrcOutXform;
      SK_FLIP_OUT_CHECK: return source == SrcOutXform || any_array;
      default: begin
        if (source == SrcAccTag) return 1;
        return (flip.array < 0) ? any_array : source == flip.array;
      end
    endcase
  endfunction

  function sk_flip fired_flip(int pass);
    if (pass < 0 || pass >= pass_flip.size()) return null;
    if (pass_flip[pass] == null || !pass_flip[pass].fired) return null;
    return pass_flip[pass];
  endfunction

  // Latest flip injected before the given cycle
  function sk_flip latest_before(longint unsigned cycle);
    sk_flip found;
    foreach (job_flips[i]) begin
      if (job_flips[i].fired && job_flips[i].cycle <= cycle
          && (found == null || job_flips[i].cycle > found.cycle))
        found = job_flips[i];
    end
    return found;
  endfunction

  // A detection belongs to a fired flip whose site it names: the flip of the
  // pass that owns the logged tile, then the passes beside it (a report can
  // carry the tile of the pass before), then the latest such flip. A report
  // that names no flipped site is kept on the latest flip as a foreign
  // report and is not a detection.
  function sk_flip charge_detection(sk_log_push_t push, output bit fits);
    int     owners                                   [$];
    int     tries                                    [3];
    sk_flip flip;
    sk_flip found;

    // The logged tile has a pass in every k-group; the latest one filled
    // before the push comes first
    for (int group = int'(job_groups) - 1; group >= 0; group--) begin
      int pass = pass_of(push.tile_y, push.tile_x, group);
      if (pass >= 0 && pass <= push.last_filled) owners.push_back(pass);
    end
    if (owners.size() == 0) owners.push_back(pass_of(push.tile_y, push.tile_x, 0));

    fits = 1;
    foreach (owners[o]) begin
      tries = '{owners[o], owners[o] + 1, owners[o] - 1};
      foreach (tries[i]) begin
        flip = fired_flip(tries[i]);
        if (flip != null && flip.cycle <= push.cycle && site_fits(flip, push.source, push.kind))
          return flip;
      end
    end
    foreach (job_flips[i]) begin
      flip = job_flips[i];
      if (flip.fired && flip.cycle <= push.cycle && site_fits(flip, push.source, push.kind)
          && (found == null || flip.cycle > found.cycle))
        found = flip;
    end
    if (found != null) begin
      found.by_time = 1;
      return found;
    end
    fits = 0;
    return latest_before(push.cycle);
  endfunction

  // Wrong output belongs to the flip of its pass, else to the latest flip
  // injected before that pass's drain could end
  function sk_flip charge_output(int pass);
    sk_flip flip = fired_flip(pass);
    if (flip != null) return flip;
    for (int back = 1; back <= 2; back++) begin
      flip = fired_flip(pass - back);
      if (flip != null) begin
        flip.by_time = 1;
        return flip;
      end
    end
    flip = latest_before(env.sys.cycle);
    if (flip != null) flip.by_time = 1;
    return flip;
  endfunction

  // -------------------------------------------------------------------------
  // One job
  // -------------------------------------------------------------------------
  virtual function void campaign_passes(sk_layer layer, output sk_pass_t passes[$]);
    layer_passes(layer, passes);
  endfunction

  function void index_passes();
    int unsigned side = tile_pixels(job);
    int unsigned tiles_y = (job.ho + side - 1) / side;
    job_tiles_x   = (job.wo + side - 1) / side;
    job_tiles     = tiles_y * job_tiles_x;
    job_group_kbs = group_kbs(job.cb_count);
    job_groups    = (job.kb_count + job_group_kbs - 1) / job_group_kbs;
    job_chunks    = (job.cb_count + 7) / 8;
    campaign_passes(job, job_passes);
    job_pass_of = new[job_groups * job_tiles];
    foreach (job_pass_of[i]) job_pass_of[i] = -1;
    foreach (job_passes[p]) begin
      int unsigned group = job_passes[p].kb0 / job_group_kbs;
      for (int unsigned slot = 0; slot < job_passes[p].ntiles; slot++)
      job_pass_of[group*job_tiles+job_passes[p].ty[slot]*job_tiles_x+job_passes[p].tx[slot]] = p;
    end
    if (job_chunks > 1) chunk_jobs++;
    if (job_groups > 1) group_jobs++;
    if (job_chunks > most_chunks) most_chunks = job_chunks;
    if (job_groups > most_groups) most_groups = job_groups;
  endfunction

  // Four times the array, drain and fill work of every pass, and of a
  // weight load per pass where the k-groups take turns, so that a job
  // stalled by a flip is found without waiting for the general job bound
  function longint unsigned campaign_bound();
    longint unsigned work = 0;
    foreach (job_passes[p]) begin
      longint unsigned nkb = job_passes[p].nkb;
      longint unsigned ncb = job.cb_count;
      work += 8 * nkb * ncb + 24 * nkb + 8 * ncb + 40;
      if (job_groups > 1) work += 18 * nkb * ncb;
    end
    return 10_000 + 4 * work;
  endfunction

  task run_job(sk_layer layer);
    longint unsigned begun;
    longint unsigned bound;
    int unsigned     repeat_before;
    int unsigned     stray_before;
    int unsigned     corrections_before;
    int unsigned     status;
    int unsigned     result;
    int unsigned     corr_count;
    int unsigned     data0         [ $];
    int unsigned     data1         [ $];
    int unsigned     wrong         [];
    int unsigned     missing       [];
    int unsigned     repeated      [];
    bit              written       [];
    bit              overflow;
    bit              ended;
    sk_flip          charged;
    string           job_text;

    job = layer;
    jobs++;
    index_passes();
    plan_job();
    clear_job_watch();

    // Write-check failures of a campaign job are effects of its flips. They
    // are classified below and taken back out of the run's tally; what no
    // flip explains stays a failure.
    repeat_before      = env.write_check.repeat_bytes;
    stray_before       = env.write_check.stray_bytes;
    corrections_before = stray_corrections;

    // Assertions are off while the job runs, because a flip breaks the
    // invariants of the unit checkers by construction and one stuck register
    // can fail an assertion on every cycle. This simulator switches every
    // assertion at once, the protocol checkers' included, so the job is
    // judged at the ports, the log and the output instead.
    $assertoff;
    watch_on = 1;
    fork
      watch_job();
    join_none
    bound = campaign_bound();
    begun = env.sys.cycle;
    start_job(layer);
    ended = 0;
    while (!ended && env.sys.cycle - begun < bound) begin
      env.cycles(1);
      ended = env.sys.irq;
    end
    campaign_cycles += env.sys.cycle - begun;
    watch_on = 0;
    while (watch_running) env.cycles(1);
    sk_report::failed -= (env.write_check.repeat_bytes - repeat_before)
                       + (env.write_check.stray_bytes - stray_before);

    // hang: charged to the latest flip, and the block is reset
    if (!ended) begin
      charged = latest_before(env.sys.cycle);
      if (charged != null) charged.job_effect = $sformatf("no job end within %0d cycles", bound);
      else sk_report::fail($sformatf("campaign: %s hung with no flip injected", layer.name));
      env.reset(4);
      env.regs.idle();
      env.cycles(4);
      env.mem.clear_faults();
      env.ring_setup(4);
      env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);
      result   = res_timeout;
      job_text = "hang";
    end else begin
      env.read(sk_reg::status, status);
      result   = sk_reg::result_of(status);
      job_text = result_name(result);
      env.read(sk_reg::corr_count, corr_count);
      sk_report::check(corr_count == corr_seen, $sformatf(
                       "campaign: %s CORR_COUNT %0d, %0d corrections counted at the scratchpad",
                       layer.name,
                       corr_count,
                       corr_seen
                       ));
      read_log(data0, data1, overflow);
      clear_job_state();
    end
    $asserton;

    // detections
    foreach (pushes[i]) begin
      bit fits;
      charged = charge_detection(pushes[i], fits);
      if (charged != null && !fits) begin
        charged.foreign_reports++;
        continue;
      end
      if (charged == null) begin
        sk_report::fail($sformatf(
                        "campaign: %s logged source %0d kind %0d with no flip injected",
                        layer.name,
                        pushes[i].source,
                        pushes[i].kind
                        ));
        continue;
      end
      if (charged.detections == 0)
        charged.detection = $sformatf(
            "source %0d kind %0d tile (y %0d, x %0d) syndrome 0x%08h at cycle %0d",
            pushes[i].source,
            pushes[i].kind,
            pushes[i].tile_y,
            pushes[i].tile_x,
            pushes[i].syndrome,
            pushes[i].cycle
        );
      charged.detections++;
    end

    // outputs against the model, per pass
    wrong    = new[job_passes.size()];
    missing  = new[job_passes.size()];
    repeated = new[job_passes.size()];
    written  = new[job_passes.size()];
    if (!campaign_model(layer)) return;
    for (int unsigned y = 0; y < layer.ho; y++) begin
      for (int unsigned x = 0; x < layer.wo; x++) begin
        bit [39:0] pixel = layer.out_addr + 40'(longint'(y) * layer.out_row_stride)
                         + 40'(longint'(x) * layer.out_pix_stride);
        for (int unsigned kk = 0; kk < layer.k; kk++) begin
          int unsigned index = (y * layer.wo + x) * layer.k + kk;
          int pass = pass_of(y / tile_pixels(layer), x / tile_pixels(layer),
                             (kk / 8) / job_group_kbs);
          if (pass < 0) begin
            sk_report::fail($sformatf(
                            "campaign: %s output (y %0d, x %0d, k %0d) in no pass",
                            layer.name, y, x, kk));
            return;
          end
          if (layer.write_count[index] == 0) begin
            if (result == sk_reg::result_ok) missing[pass]++;
            continue;
          end
          written[pass] = 1;
          if (layer.write_count[index] > 1) repeated[pass]++;
          if (env.mem.read_byte(pixel + 40'(kk)) != model_out[index]) wrong[pass]++;
        end
      end
    end
    foreach (wrong[p]) begin
      if (wrong[p] == 0 && missing[p] == 0 && repeated[p] == 0) continue;
      charged = charge_output(p);
      if (charged == null) begin
        sk_report::fail(
            $sformatf("campaign: %s pass %0d has wrong output with no flip injected", layer.name, p
            ));
        continue;
      end
      charged.wrong_bytes += wrong[p];
      charged.missing_bytes += missing[p];
      charged.repeat_bytes += repeated[p];
    end
    if (env.write_check.stray_bytes != stray_before) begin
      charged = latest_before(env.sys.cycle);
      if (charged != null)
        charged.job_effect = $sformatf(
            "%0d bytes written outside the output", env.write_check.stray_bytes - stray_before
        );
      else
        sk_report::fail($sformatf(
                        "campaign: %s wrote outside its output with no flip injected", layer.name));
    end
    if (ended && result != sk_reg::result_ok && result != res_fault) begin
      charged = latest_before(env.sys.cycle);
      if (charged != null) charged.job_effect = $sformatf("job ended with %s", job_text);
    end
    if (result == res_fault && pushes.size() == 0) begin
      charged = latest_before(env.sys.cycle);
      if (charged != null) charged.job_effect = "FAULT with no log entry";
    end
    env.write_check.remove(layer);
    if (stray_corrections != corrections_before)
      sk_report::note($sformatf("campaign: %s %0d corrections with no flipped word read", layer.name,
                                stray_corrections - corrections_before));
    classify(result, written);
  endtask

  // -------------------------------------------------------------------------
  // Classes
  // -------------------------------------------------------------------------
  task classify(int unsigned result, bit written[]);
    foreach (job_flips[i]) begin
      sk_flip flip = job_flips[i];
      bit     judged;

      // undo a flip that no write removed, so that no later job reads it
      if (flip.bad) restore(flip);
      if (!flip.fired) begin
        class_unfired[flip.kind]++;
        continue;
      end

      judged = result == sk_reg::result_ok || (flip.pass < written.size() && written[flip.pass]);
      if (flip.missed()) flip.outcome = SK_OUTCOME_MISSED;
      else if (flip.detections != 0)
        flip.outcome = (result == sk_reg::result_ok) ? SK_OUTCOME_RECOVERED : SK_OUTCOME_STOPPED;
      else if (!judged || (flip.rewound && !flip.is_ram())) flip.outcome = SK_OUTCOME_UNRESOLVED;
      else if (flip.is_ram() && flip.reads == 0) flip.outcome = SK_OUTCOME_UNREAD;
      else if (flip.is_ram() && flip.corrections != 0) flip.outcome = SK_OUTCOME_CORRECTED;
      else flip.outcome = SK_OUTCOME_HARMLESS;

      if (flip.outcome > SK_OUTCOME_MISSED) begin
        not_counted[flip.outcome]++;
        class_left[flip.kind][flip.outcome]++;
      end else if (counted.size() >= flip_target) begin
        not_counted[SK_OUTCOME_SPARE]++;
        class_left[flip.kind][SK_OUTCOME_SPARE]++;
        continue;
      end else begin
        counted.push_back(flip);
        tally[flip.kind][flip.outcome]++;
      end
      sk_report::note($sformatf(
                      "flip %0d: %s, %s bit %0d, cycle %0d, %s pass %0d: %s, %s",
                      flip.id,
                      class_name(
                          flip.kind
                      ),
                      flip.site,
                      flip.bit_index,
                      flip.cycle,
                      flip.layer_name,
                      flip.pass,
                      outcome_name(
                          flip.outcome
                      ),
                      flip.effect()
                      ));
    end
  endtask

  task restore(sk_flip flip);
    flip_word(flip);
    flip.bad = 0;
  endtask

  // RAM words: sk_fault's paths, or a RAM found through VPI
  function void word_access(sk_flip flip, output bit rd, output bit wr, output int raddr,
                            output int waddr);
    int read;
    int write;
    if (flip.ram_index < 0) begin
      fault.ram_access(flip.word.kind, flip.word.unit, flip.word.half, rd, wr, raddr, waddr);
      return;
    end
    void'(sk_ram_access(flip.ram_index, read, write, raddr, waddr));
    rd = read == 1;
    wr = write == 1;
  endfunction

  task flip_word(sk_flip flip);
    if (flip.ram_index < 0) begin
      fault.flip(flip.word);
      return;
    end
    foreach (flip.word.bits[i]) begin
      if (sk_ram_flip(flip.ram_index, flip.word.addr, flip.word.bits[i]) < 0)
        sk_report::fail($sformatf("campaign: VPI refused a flip of %s", flip.site));
    end
    sk_report::note($sformatf("fault: flipped %s at cycle %0d", flip.site, env.sys.cycle));
  endtask

  // Hook for a flip whose stage can end before its aim
  virtual function bit may_fire(sk_flip flip);
    return 1;
  endfunction

  // Reference outputs of a campaign job into model_out
  virtual function bit campaign_model(sk_layer layer);
    return run_model(layer);
  endfunction

  static function string outcome_name(sk_outcome_e outcome);
    case (outcome)
      SK_OUTCOME_CORRECTED:  return "corrected";
      SK_OUTCOME_RECOVERED:  return "detected and recovered";
      SK_OUTCOME_STOPPED:    return "detected and stopped";
      SK_OUTCOME_HARMLESS:   return "harmless";
      SK_OUTCOME_MISSED:     return "MISSED";
      SK_OUTCOME_UNRESOLVED: return "not resolved (pass discarded or rerun for another flip)";
      SK_OUTCOME_UNREAD:     return "not counted (word never read)";
      default:               return "not counted (beyond the campaign)";
    endcase
  endfunction

  // -------------------------------------------------------------------------
  // fault_campaign
  // -------------------------------------------------------------------------
  // Sizes of a random campaign layer. 65% have one chunk and one k-group
  // per pass (C and K up to 24), 15% two chunks (C of 65 to 96, K up to
  // 16), 10% two or three k-groups (C up to 16, K of 65 to 136) and 10%
  // both (C of 65 to 80, K of 57 to 64). The weight load and the
  // first fill of a deeper job cost more than several of its passes, so the
  // deeper kinds keep enough tiles for several passes: H and W run from low
  // to high in the shallow kind, and from deep_low to deep_high, or to the
  // middle of that range for both, in the others.
  function void campaign_sizes(int unsigned low, int unsigned high, int unsigned deep_low,
                               int unsigned deep_high, output int unsigned h,
                               output int unsigned w, output int unsigned c,
                               output int unsigned k);
    int unsigned shape = $urandom_range(0, 19);
    if (shape < 13) begin
      c = $urandom_range(1, 24);
      k = $urandom_range(1, 24);
    end else if (shape < 16) begin
      c = $urandom_range(65, 96);
      k = $urandom_range(1, 16);
    end else if (shape < 18) begin
      c = $urandom_range(1, 16);
      k = $urandom_range(65, 136);
    end else begin
      c         = $urandom_range(65, 80);
      k         = $urandom_range(57, 64);
      deep_high = (deep_low + deep_high) / 2;
    end
    if (shape >= 13) begin
      low  = deep_low;
      high = deep_high;
    end
    h = $urandom_range(low, high);
    w = $urandom_range(low, high);
  endfunction

  // Random dense 3x3 layers and two jobs on the target shape
  function sk_layer campaign_layer(int unsigned index);
    string       name = $sformatf("campaign_%0d", index);
    int unsigned op = $urandom_range(0, 1);
    int unsigned h;
    int unsigned w;
    int unsigned c;
    int unsigned k;

    if (index % 100 == 10 && index / 100 < TargetJobs)
      return make_layer({name, "_target"}, 1, 56, 56, 64, 64, 0);
    campaign_sizes(6, 24, 8, 20, h, w, c, k);
    return make_layer(name, op, h, w, c, k, $urandom_range(0, 1));
  endfunction

  // The 1x1 slice: random 1x1 layers of the same draw, odd sizes included
  // so that edge tiles are partial
  function sk_layer conv1_layer(int unsigned index);
    string       name = $sformatf("conv1_campaign_%0d", index);
    int unsigned h;
    int unsigned w;
    int unsigned c;
    int unsigned k;

    campaign_sizes(3, 40, 3, 20, h, w, c, k);
    return make_layer(name, 2, h, w, c, k, $urandom_range(0, 1));
  endfunction

  task fault_campaign();
    int unsigned totals       [5];
    int unsigned missed_count;
    real         covered;

    fault_setup();
    env.mem.read_latency  = $urandom_range(8, 30);
    env.mem.write_latency = $urandom_range(8, 30);
    env.mem.set_backpressure(90, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));
    if (!scan_sites()) return;

    while (counted.size() < flip_target) begin
      run_job(conv1 ? conv1_layer(jobs) : campaign_layer(jobs));
      if (jobs > 20 * flip_target) begin
        sk_report::fail($sformatf(
                        "campaign: only %0d flips counted in %0d jobs", counted.size(), jobs));
        break;
      end
    end

    report(totals, missed_count, covered);
  endtask

  function void report(output int unsigned totals[5], output int unsigned missed_count,
                       output real covered);
    int unsigned by_time = 0;
    int unsigned chunk_flips = 0;
    int unsigned group_flips = 0;

    foreach (totals[o]) totals[o] = 0;
    sk_report::note("campaign: flips per site class");
    sk_report::note($sformatf(
                    "  %-22s %6s %10s %10s %10s %10s %7s",
                    "class",
                    "flips",
                    "corrected",
                    "recovered",
                    "stopped",
                    "harmless",
                    "missed"
                    ));
    for (int kind = 0; kind < Classes; kind++) begin
      int unsigned sum = 0;
      if (class_share(kind) == 0) continue;
      for (int o = 0; o < 5; o++) begin
        sum += tally[kind][o];
        totals[o] += tally[kind][o];
      end
      sk_report::note($sformatf(
                      "  %-22s %6d %10d %10d %10d %10d %7d",
                      class_name(
                          kind
                      ),
                      sum,
                      tally[kind][0],
                      tally[kind][1],
                      tally[kind][2],
                      tally[kind][3],
                      tally[kind][4]
                      ));
    end
    missed_count = totals[SK_OUTCOME_MISSED];

    // drawn flips left out, per class and reason
    sk_report::note("campaign: drawn flips not counted, per site class");
    sk_report::note($sformatf("  %-22s %9s %10s %10s %10s", "class", "not fired", "unresolved",
                              "never read", "spare"));
    for (int kind = 0; kind < Classes; kind++) begin
      if (class_share(kind) == 0) continue;
      $display("MEASURE %s not counted %-22s not fired %4d, unresolved %4d, never read %4d, spare %4d",
               run_name, class_name(kind), class_unfired[kind],
               class_left[kind][SK_OUTCOME_UNRESOLVED], class_left[kind][SK_OUTCOME_UNREAD],
               class_left[kind][SK_OUTCOME_SPARE]);
    end
    sk_report::note("  not fired: the aim passed during a recovery, the stage never started");
    sk_report::note("  again, or a RAM word waited for a write that did not come");
    sk_report::note("  unresolved: the pass was discarded or rerun for another flip");
    sk_report::note("  never read: the flipped RAM word was overwritten or left unread");
    sk_report::note("  spare: fired after the campaign had its flips");
    covered = 100.0 * real'(counted.size() - missed_count) / real'(counted.size());

    sk_report::note("campaign: missed flips (site, bit, cycle, layer, effect)");
    foreach (counted[i]) begin
      if (counted[i].outcome != SK_OUTCOME_MISSED) continue;
      $display("MISS %s bit %0d, cycle %0d, %s pass %0d (%s): %s", counted[i].site,
               counted[i].bit_index, counted[i].cycle, counted[i].layer_name, counted[i].pass,
               class_name(counted[i].kind), counted[i].effect());
    end

    foreach (counted[i]) begin
      if (counted[i].by_time) by_time++;
      if (counted[i].layer_chunks > 1) chunk_flips++;
      if (counted[i].layer_groups > 1) group_flips++;
    end
    $display("MEASURE %s flips %0d in %0d jobs, %0d cycles, %0d charged by time", run_name,
             counted.size(), jobs, campaign_cycles, by_time);
    $display(
        "MEASURE %s layers of 2 to %0d chunks: %0d jobs, %0d flips; of 2 to %0d k-groups: %0d jobs, %0d flips",
        run_name, most_chunks, chunk_jobs, chunk_flips, most_groups, group_jobs, group_flips);
    $display(
        "MEASURE %s corrected %0d, detected and recovered %0d, detected and stopped %0d, harmless %0d, missed %0d",
        run_name, totals[0], totals[1], totals[2], totals[3], totals[4]);
    $display("MEASURE %s not missed %0.2f%% (target 99%%)", run_name, covered);
    $display(
        "MEASURE %s not counted: %0d in passes discarded or rerun for another flip, %0d RAM words never read, %0d beyond %0d; %0d corrections with no flipped word read",
        run_name, not_counted[SK_OUTCOME_UNRESOLVED], not_counted[SK_OUTCOME_UNREAD],
        not_counted[SK_OUTCOME_SPARE], flip_target, stray_corrections);
    sk_report::check(counted.size() == flip_target, $sformatf(
                     "campaign: %0d flips counted, %0d needed", counted.size(), flip_target));
    sk_report::check(fill_mismatches == 0, $sformatf(
                     "campaign: %0d V fills named no chunk of the planned passes",
                     fill_mismatches));
    sk_report::check(covered >= 99.0, $sformatf(
                     "campaign: %0.2f%% of flips corrected, detected or harmless, target 99%% (%0d missed)",
                     covered,
                     missed_count
                     ));
  endfunction
endclass

`include "sk_sparse_campaign.svh"
