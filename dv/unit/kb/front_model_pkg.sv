// ============================================================================
// front_model_pkg.sv: key and range model from the datasheet tables
// ============================================================================

package front_model_pkg;

  typedef logic [511:0] beat_t;
  typedef logic [383:0] key_t;
  typedef logic [7:0] prof_ctrl_t;
  typedef logic [31:0] range_reg_t;

  // ==========================================================================
  // Beat fields
  // ==========================================================================

  function automatic logic [15:0] beat_sport(beat_t beat);
    return beat[415:400];
  endfunction

  function automatic logic [15:0] beat_dport(beat_t beat);
    return beat[431:416];
  endfunction

  function automatic logic beat_l4(beat_t beat);
    return beat[448+3];
  endfunction

  // ==========================================================================
  // Range checkers
  // ==========================================================================

  function automatic logic [31:0] range_hits(beat_t beat, range_reg_t ranges[32]);
    logic [31:0] hits;
    int port;
    int low;
    int high;

    hits = '0;
    for (int i = 0; i < 32; i++) begin
      port = (i < 16) ? int'(beat_sport(beat)) : int'(beat_dport(beat));
      low = int'(ranges[i][15:0]);
      high = int'(ranges[i][31:16]);
      hits[i] = beat_l4(beat) && low <= port && port <= high;
    end
    return hits;
  endfunction

  // ==========================================================================
  // Keys
  // ==========================================================================

  function automatic logic key_wide(prof_ctrl_t ctrl);
    return ctrl[1:0] == 2'd1;
  endfunction

  function automatic key_t build_key(beat_t beat, prof_ctrl_t ctrl, range_reg_t ranges[32]);
    key_t key;
    logic opt_vlan;
    logic opt_dscp;
    logic opt_tcpf;
    logic opt_inport;
    logic [11:0] vid;
    logic [2:0] pcp;
    logic [5:0] dscp;
    logic [7:0] tcpf;
    logic [7:0] inport;

    opt_vlan = ctrl[4];
    opt_dscp = ctrl[5];
    opt_tcpf = ctrl[6];
    opt_inport = ctrl[7];

    // optional fields, zero unless enabled and present
    vid = (opt_vlan && beat[448+0]) ? beat[123:112] : '0;
    pcp = (opt_vlan && beat[448+0]) ? beat[127:125] : '0;
    dscp = opt_dscp ? beat[397:392] : '0;
    tcpf = (opt_tcpf && beat[448+4]) ? beat[439:432] : '0;
    inport = opt_inport ? beat[447:440] : '0;

    key = '0;
    case (ctrl[1:0])
      2'd0: begin
        key[31:0]    = beat[287:256];
        key[63:32]   = beat[159:128];
        key[71:64]   = beat[391:384];
        key[87:72]   = beat[415:400];
        key[103:88]  = beat[431:416];
        key[109:104] = dscp;
        key[117:110] = tcpf;
        key[129:118] = vid;
        key[132:130] = pcp;
        key[140:133] = inport;
        key[191:160] = range_hits(beat, ranges);
      end
      2'd1: begin
        key[127:0]   = beat[383:256];
        key[255:128] = beat[255:128];
        key[263:256] = beat[391:384];
        key[279:264] = beat[415:400];
        key[295:280] = beat[431:416];
        key[301:296] = dscp;
        key[309:302] = tcpf;
        key[321:310] = vid;
        key[324:322] = pcp;
        key[332:325] = inport;
        key[383:352] = range_hits(beat, ranges);
      end
      2'd2: begin
        key[47:0]    = beat[47:0];
        key[95:48]   = beat[95:48];
        key[111:96]  = beat[111:96];
        key[123:112] = vid;
        key[126:124] = pcp;
        key[134:127] = inport;
        key[140:135] = dscp;
        key[148:141] = tcpf;
        key[191:160] = range_hits(beat, ranges);
      end
      default: key = '0;
    endcase
    return key;
  endfunction

endpackage
