// Pinite-ITP index, tag, chunk and history-fold functions, included after pn_itp_params.vh

// A chunk at position i of the history is folded to the field width and
// rotated left by i bits for an index and by 3i bits for a tag. The folds are
// XOR-linear in the chunks, so a shift of the history only rotates them.
localparam integer IDX_STEP = 1;
localparam integer TAG_STEP = 3;

// FIELD FOLDS
function automatic [T0_W-1:0] pn_itp_t0_index;
  input [PC_W-1:0] pc;
  integer b;
  begin
    pn_itp_t0_index = {T0_W{1'b0}};
    for (b = 0; b < PC_W; b = b + 1) pn_itp_t0_index[b%T0_W] = pn_itp_t0_index[b%T0_W] ^ pc[b];
  end
endfunction

function automatic [TAB_W-1:0] pn_itp_pc_index;
  input [PC_W-1:0] pc;
  integer b;
  begin
    pn_itp_pc_index = {TAB_W{1'b0}};
    for (b = 0; b < PC_W; b = b + 1) pn_itp_pc_index[b%TAB_W] = pn_itp_pc_index[b%TAB_W] ^ pc[b];
  end
endfunction

function automatic [ITAG_W-1:0] pn_itp_pc_tag;
  input [PC_W-1:0] pc;
  integer b;
  begin
    pn_itp_pc_tag = {ITAG_W{1'b0}};
    for (b = TAB_W; b < PC_W; b = b + 1)
      pn_itp_pc_tag[(b-TAB_W)%ITAG_W] = pn_itp_pc_tag[(b-TAB_W)%ITAG_W] ^ pc[b];
  end
endfunction

function automatic [CHUNK_W-1:0] pn_itp_chunk;
  input [TGT_W-1:0] target;
  integer b;
  begin
    pn_itp_chunk = {CHUNK_W{1'b0}};
    for (b = 0; b < TGT_W; b = b + 1) pn_itp_chunk[b%CHUNK_W] = pn_itp_chunk[b%CHUNK_W] ^ target[b];
  end
endfunction

// CHUNK PLACEMENT
function automatic [TAB_W-1:0] pn_itp_place_index;
  input [CHUNK_W-1:0] chunk;
  input integer position;
  integer b;
  begin
    pn_itp_place_index = {TAB_W{1'b0}};
    for (b = 0; b < CHUNK_W; b = b + 1)
      pn_itp_place_index[(b+position*IDX_STEP)%TAB_W] =
          pn_itp_place_index[(b+position*IDX_STEP)%TAB_W] ^ chunk[b];
  end
endfunction

function automatic [ITAG_W-1:0] pn_itp_place_tag;
  input [CHUNK_W-1:0] chunk;
  input integer position;
  integer b;
  begin
    pn_itp_place_tag = {ITAG_W{1'b0}};
    for (b = 0; b < CHUNK_W; b = b + 1)
      pn_itp_place_tag[(b+position*TAG_STEP)%ITAG_W] =
          pn_itp_place_tag[(b+position*TAG_STEP)%ITAG_W] ^ chunk[b];
  end
endfunction

// HISTORY FOLDS
// Table k (1 to NT) folds the newest 2^(k-1) chunks.
function automatic [FOLD_W-1:0] pn_itp_fold;
  input [HIST_W-1:0] history;
  integer k;
  integer i;
  reg [TAB_W-1:0] index_fold;
  reg [ITAG_W-1:0] tag_fold;
  begin
    pn_itp_fold = {FOLD_W{1'b0}};
    for (k = 1; k <= NT; k = k + 1) begin
      index_fold = {TAB_W{1'b0}};
      tag_fold = {ITAG_W{1'b0}};
      for (i = 0; i < (1 << (k - 1)); i = i + 1) begin
        index_fold = index_fold ^ pn_itp_place_index(history[i*CHUNK_W+:CHUNK_W], i);
        tag_fold = tag_fold ^ pn_itp_place_tag(history[i*CHUNK_W+:CHUNK_W], i);
      end
      pn_itp_fold[(k-1)*TAB_W+:TAB_W] = index_fold;
      pn_itp_fold[IFOLD_W+(k-1)*ITAG_W+:ITAG_W] = tag_fold;
    end
  end
endfunction

// Folds of {history, chunk} shifted by one chunk: the old fold moves up one
// position, the chunk leaving each window is taken out, the new one goes in.
function automatic [FOLD_W-1:0] pn_itp_fold_shift;
  input [FOLD_W-1:0] fold;
  input [HIST_W-1:0] history;
  input [CHUNK_W-1:0] chunk;
  integer k;
  integer length;
  reg [TAB_W-1:0] index_fold;
  reg [ITAG_W-1:0] tag_fold;
  begin
    for (k = 1; k <= NT; k = k + 1) begin
      length = 1 << (k - 1);
      index_fold = fold[(k-1)*TAB_W+:TAB_W] ^
          pn_itp_place_index(history[(length-1)*CHUNK_W+:CHUNK_W], length - 1);
      tag_fold = fold[IFOLD_W+(k-1)*ITAG_W+:ITAG_W] ^
          pn_itp_place_tag(history[(length-1)*CHUNK_W+:CHUNK_W], length - 1);
      index_fold = {index_fold[TAB_W-1-(IDX_STEP%TAB_W):0], index_fold[TAB_W-1:TAB_W-(IDX_STEP%TAB_W)]};
      tag_fold = {tag_fold[ITAG_W-1-TAG_STEP:0], tag_fold[ITAG_W-1:ITAG_W-TAG_STEP]};
      pn_itp_fold_shift[(k-1)*TAB_W+:TAB_W] = index_fold ^ pn_itp_place_index(chunk, 0);
      pn_itp_fold_shift[IFOLD_W+(k-1)*ITAG_W+:ITAG_W] = tag_fold ^ pn_itp_place_tag(chunk, 0);
    end
  end
endfunction
