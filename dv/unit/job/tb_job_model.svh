// Job unit reference model

typedef struct {
  int unsigned prb_start;
  int unsigned prb_count;
  int unsigned sym_first;
  int unsigned sym_last;
  int unsigned layers;
  int unsigned comb;
  int unsigned comb_offset;
  int unsigned rx_mode;
  int unsigned est_policy;
  bit [3:0]    cover_bits;
  int unsigned cshift[4];
  longint unsigned pilot_addr;
  longint unsigned report_addr;
} m_user_s;

typedef struct {
  int unsigned slot;
  int unsigned num_users;
  int unsigned carrier_prb;
  bit          causal;
  bit [13:0]   pilot_mask;
  int unsigned job_id;
  int unsigned deadline;
  m_user_s     users[16];
} m_job_s;

typedef struct {
  int unsigned prb_first;
  int unsigned prb_count;
  int unsigned sym_first;
  int unsigned sym_last;
  int unsigned num_layers;
  int unsigned layer_user[4];
  int unsigned layer_port[4];
} m_seg_s;

typedef struct {
  int unsigned     ctx;
  int unsigned     user;
  int unsigned     pidx;
  longint unsigned addr;
  int unsigned     beats;
} m_fetch_s;

typedef struct {
  int unsigned reason;
  bit          causal;
  int unsigned code[16];
  bit          accepted[16];
  int unsigned pilot_count[16];
  int unsigned pilot_base[16];
  bit          group_multi[16];
  bit [3:0]    pidx[16];
  m_seg_s      segs[$];
} m_result_s;

// Build options seen by the model
typedef struct {
  int unsigned max_users;
  int unsigned max_prb;
  int unsigned num_layers;
  int unsigned ring_symbols;
  bit          irc_ok;
  bit [7:0]    est_mask;
} m_build_s;

function automatic int unsigned m_comb_size(int unsigned comb);
  case (comb)
    0: return 2;
    1: return 4;
    2: return 8;
    default: return 0;
  endcase
endfunction

function automatic int unsigned m_shift(bit cover_bits, int unsigned cshift);
  return (cshift + 4 * cover_bits) % 8;
endfunction

function automatic bit m_orthogonal(int unsigned a, int unsigned b);
  int unsigned d;
  d = (a + 8 - b) % 8;
  return (d == 2) || (d == 4) || (d == 6);
endfunction

function automatic int unsigned m_popcount14(bit [13:0] mask);
  int unsigned n = 0;
  for (int s = 0; s < 14; s++) n += mask[s];
  return n;
endfunction

// Reject codes, as numbers of reject_e
localparam int unsigned M_NONE = 0;
localparam int unsigned M_PRB_RANGE = 1;
localparam int unsigned M_ZERO_PRB = 2;
localparam int unsigned M_LAYERS = 3;
localparam int unsigned M_PORT_COLLIDE = 4;
localparam int unsigned M_NOT_ORTHO = 5;
localparam int unsigned M_SYM_RANGE = 6;
localparam int unsigned M_NO_PILOT = 7;
localparam int unsigned M_UNSUPPORTED = 8;
localparam int unsigned M_PILOT_COUNT = 9;

function automatic int unsigned m_own_code(m_job_s job, int unsigned u, m_build_s build,
                                           bit [3:0] pidx);
  m_user_s     x;
  int unsigned size;
  bit          unsupported;
  x = job.users[u];
  size = m_comb_size(x.comb);
  if (x.prb_count == 0) return M_ZERO_PRB;
  if (x.prb_start + x.prb_count > job.carrier_prb) return M_PRB_RANGE;
  if (x.layers == 0 || x.layers > build.num_layers) return M_LAYERS;
  if (x.sym_first > x.sym_last || x.sym_last > 13) return M_SYM_RANGE;
  unsupported = (size == 0) || (x.comb_offset >= size);
  if (!(x.rx_mode == 0 || x.rx_mode == 1 || (x.rx_mode == 2 && build.irc_ok))) unsupported = 1;
  if (x.est_policy > 7 || !build.est_mask[x.est_policy]) unsupported = 1;
  for (int a = 0; a < x.layers; a++) if (x.cshift[a] > 7) unsupported = 1;
  if (unsupported) return M_UNSUPPORTED;
  for (int a = 0; a < x.layers; a++)
  for (int b = a + 1; b < x.layers; b++)
  if (x.cover_bits[a] == x.cover_bits[b] && x.cshift[a] == x.cshift[b]) return M_PORT_COLLIDE;
  for (int a = 0; a < x.layers; a++)
  for (int b = a + 1; b < x.layers; b++)
  if (!m_orthogonal(m_shift(x.cover_bits[a], x.cshift[a]), m_shift(x.cover_bits[b], x.cshift[b])))
    return M_NOT_ORTHO;
  if (pidx == 0) return M_NO_PILOT;
  return M_NONE;
endfunction

function automatic bit m_overlap(m_user_s a, m_user_s b);
  return (a.prb_start < b.prb_start + b.prb_count) && (b.prb_start < a.prb_start + a.prb_count);
endfunction

function automatic bit m_same_group(m_user_s a, m_user_s b);
  return m_overlap(a, b) && a.comb == b.comb && a.comb_offset == b.comb_offset;
endfunction

// An accepted user below u is in u's comb group and overlaps it
function automatic bit m_joins_group(m_job_s job, bit accepted[16], int unsigned u);
  for (int unsigned k = 0; k < u; k++)
  if (accepted[k] && m_same_group(job.users[u], job.users[k])) return 1;
  return 0;
endfunction

function automatic int unsigned m_pair_code(m_user_s x, m_user_s y);
  int unsigned min_size;
  bit          meet;
  if (!m_overlap(x, y)) return M_NONE;
  if (x.sym_first != y.sym_first || x.sym_last != y.sym_last) return M_SYM_RANGE;
  min_size = m_comb_size(x.comb) < m_comb_size(y.comb) ? m_comb_size(x.comb) : m_comb_size(y.comb);
  meet = (x.comb_offset % min_size) == (y.comb_offset % min_size);
  if (!meet) return M_NONE;
  if (x.comb != y.comb || x.comb_offset != y.comb_offset) return M_PORT_COLLIDE;
  if (x.prb_start != y.prb_start || x.prb_count != y.prb_count) return M_PORT_COLLIDE;
  for (int a = 0; a < x.layers; a++)
  for (int b = 0; b < y.layers; b++)
  if (x.cover_bits[a] == y.cover_bits[b] && x.cshift[a] == y.cshift[b]) return M_PORT_COLLIDE;
  for (int a = 0; a < x.layers; a++)
  for (int b = 0; b < y.layers; b++)
  if (!m_orthogonal(m_shift(x.cover_bits[a], x.cshift[a]), m_shift(y.cover_bits[b], y.cshift[b])))
    return M_NOT_ORTHO;
  return M_NONE;
endfunction

function automatic int unsigned m_pilot_count(m_user_s x);
  int unsigned size;
  int unsigned count = 0;
  size = m_comb_size(x.comb);
  for (int unsigned sc = 12 * x.prb_start; sc < 12 * (x.prb_start + x.prb_count); sc++)
  if (sc % size == x.comb_offset) count++;
  return count;
endfunction

function automatic m_result_s m_validate(m_job_s job, bit prev_valid, int unsigned prev_slot,
                                         m_build_s build);
  m_result_s r;
  int unsigned pos[$];
  int unsigned first;
  int unsigned last;
  int unsigned need;
  int unsigned store;
  int unsigned step;

  r.reason = 0;
  r.causal = 0;
  for (int u = 0; u < 16; u++) begin
    r.code[u] = M_NONE;
    r.accepted[u] = 0;
    r.pilot_count[u] = 0;
    r.pilot_base[u] = 0;
    r.group_multi[u] = 0;
    r.pidx[u] = 0;
  end
  r.segs.delete();

  step = (job.slot + 256 - prev_slot) % 256;
  if (job.num_users == 0 || job.num_users > build.max_users) r.reason = 1;
  else if (job.carrier_prb == 0 || job.carrier_prb > build.max_prb) r.reason = 2;
  else if (job.pilot_mask == 0 || m_popcount14(job.pilot_mask) > 4) r.reason = 3;
  else if (prev_valid && (step == 0 || step > 127)) r.reason = 4;
  if (r.reason != 0) return r;

  for (int s = 0; s < 14; s++) if (job.pilot_mask[s]) pos.push_back(s);
  first = pos[0];
  last  = pos[pos.size()-1];
  if (first + 2 > build.ring_symbols) begin
    r.reason = 6;
    return r;
  end
  need = (last - first + 1 - pos.size());
  if (first > need) need = first;
  need += 2;
  r.causal = job.causal || (need > build.ring_symbols);

  store = 0;
  for (int u = 0; u < job.num_users; u++) begin
    m_user_s     x;
    int unsigned code;
    int unsigned max_load;
    x = job.users[u];
    for (int p = 0; p < pos.size(); p++)
    if (pos[p] >= x.sym_first && pos[p] <= x.sym_last) r.pidx[u][p] = 1;
    code = m_own_code(job, u, build, r.pidx[u]);
    if (code == M_NONE) begin
      for (int k = 0; k < u; k++) begin
        if (r.accepted[k]) begin
          code = m_pair_code(x, job.users[k]);
          if (code != M_NONE) break;
        end
      end
    end
    if (code == M_NONE) begin
      max_load = 0;
      for (int unsigned prb = x.prb_start; prb < x.prb_start + x.prb_count; prb++) begin
        int unsigned load = x.layers;
        for (int k = 0; k < u; k++)
        if (r.accepted[k] && prb >= job.users[k].prb_start
              && prb < job.users[k].prb_start + job.users[k].prb_count)
          load += job.users[k].layers;
        if (load > max_load) max_load = load;
      end
      if (max_load > build.num_layers) code = M_LAYERS;
      else if (m_pilot_count(x) < 4 && (x.layers > 1 || m_joins_group(job, r.accepted, u)))
        code = M_UNSUPPORTED;
      else if (store + m_pilot_count(x) > 4096) code = M_PILOT_COUNT;
    end
    r.code[u] = code;
    if (code == M_NONE) begin
      r.accepted[u] = 1;
      r.pilot_count[u] = m_pilot_count(x);
      r.pilot_base[u] = store;
      store += r.pilot_count[u];
    end else begin
      r.pidx[u] = 0;
    end
  end

  for (int u = 0; u < 16; u++) begin
    if (!r.accepted[u]) continue;
    r.group_multi[u] = job.users[u].layers > 1;
    for (int v = 0; v < 16; v++)
    if (v != u && r.accepted[v] && m_same_group(job.users[u], job.users[v])) r.group_multi[u] = 1;
  end

  // Segment walk
  begin
    bit          open = 0;
    int unsigned open_first = 0;
    int unsigned prev_list      [$];
    for (int unsigned prb = 0; prb < job.carrier_prb; prb++) begin
      int unsigned list[$];
      m_seg_s      seg;
      for (int u = 0; u < 16; u++)
      if (r.accepted[u] && prb >= job.users[u].prb_start
            && prb < job.users[u].prb_start + job.users[u].prb_count)
        for (int p = 0; p < job.users[u].layers; p++) list.push_back(u * 4 + p);
      // Order the pairs by comb offset and effective shift
      for (int i = 0; i < list.size(); i++) begin
        for (int j = 0; j + 1 < list.size() - i; j++) begin
          m_user_s a = job.users[list[j]/4];
          m_user_s b = job.users[list[j+1]/4];
          int unsigned key_a = a.comb_offset * 8 + m_shift(
              a.cover_bits[list[j]%4], a.cshift[list[j]%4]
          );
          int unsigned key_b = b.comb_offset * 8 + m_shift(
              b.cover_bits[list[j+1]%4], b.cshift[list[j+1]%4]
          );
          if (key_a > key_b) begin
            int unsigned swap = list[j];
            list[j]   = list[j+1];
            list[j+1] = swap;
          end
        end
      end
      if (list.size() == 0) begin
        open = 0;
        continue;
      end
      if (open && (prb % 2 == 1) && open_first == prb - 1 && list == prev_list) begin
        r.segs[r.segs.size()-1].prb_count = 2;
        open = 0;
        continue;
      end
      seg.prb_first  = prb;
      seg.prb_count  = 1;
      seg.num_layers = list.size();
      for (int l = 0; l < 4; l++) begin
        seg.layer_user[l] = l < list.size() ? list[l] / 4 : 0;
        seg.layer_port[l] = l < list.size() ? list[l] % 4 : 0;
      end
      seg.sym_first = job.users[list[0]/4].sym_first;
      seg.sym_last  = job.users[list[0]/4].sym_last;
      r.segs.push_back(seg);
      open = 1;
      open_first = prb;
      prev_list = list;
    end
  end
  return r;
endfunction

// Pilot fetches of one loaded job, in the order they are sent
function automatic void m_fetches(m_job_s job, m_result_s r, int unsigned ctx,
                                  ref m_fetch_s fetches[$]);
  fetches.delete();
  for (int p = 0; p < 4; p++) begin
    for (int u = 0; u < 16; u++) begin
      if (r.accepted[u] && r.pidx[u][p]) begin
        m_fetch_s    f;
        int unsigned first;
        first = 0;
        for (int q = 3; q >= 0; q--) if (r.pidx[u][q]) first = q;
        f.ctx   = ctx;
        f.user  = u;
        f.pidx  = p;
        f.beats = (r.pilot_count[u] + 3) / 4;
        f.addr  = job.users[u].pilot_addr + 16 * f.beats * (p - first);
        fetches.push_back(f);
      end
    end
  end
endfunction

// Descriptor image in 128-bit beats
function automatic void m_encode(m_job_s job, ref logic [127:0] beats[34]);
  for (int b = 0; b < 34; b++) beats[b] = '0;
  beats[0][7:0] = job.slot[7:0];
  beats[0][12:8] = job.num_users[4:0];
  beats[0][24:16] = job.carrier_prb[8:0];
  beats[0][32] = job.causal;
  beats[0][61:48] = job.pilot_mask;
  beats[1][31:0] = job.job_id;
  beats[1][63:32] = job.deadline;
  for (int u = 0; u < 16; u++) begin
    m_user_s x;
    x = job.users[u];
    beats[2+2*u][8:0] = x.prb_start[8:0];
    beats[2+2*u][24:16] = x.prb_count[8:0];
    beats[2+2*u][35:32] = x.sym_first[3:0];
    beats[2+2*u][39:36] = x.sym_last[3:0];
    beats[2+2*u][42:40] = x.layers[2:0];
    beats[2+2*u][45:44] = x.comb[1:0];
    beats[2+2*u][50:48] = x.comb_offset[2:0];
    beats[2+2*u][53:52] = x.rx_mode[1:0];
    beats[2+2*u][58:56] = x.est_policy[2:0];
    beats[2+2*u][63:60] = x.cover_bits;
    for (int p = 0; p < 4; p++) beats[2+2*u][64+4*p+:4] = x.cshift[p][3:0];
    beats[3+2*u][63:0]   = x.pilot_addr;
    beats[3+2*u][127:64] = x.report_addr;
  end
endfunction
