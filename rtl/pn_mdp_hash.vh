// Pinite-MDP table index and new-SSID functions, included after pn_mdp_params.vh

// Bit b of the PC field (address bit b + 1) is folded into bit b mod width.
function automatic [SSIT_W-1:0] pn_mdp_index;
  input [PC_W-1:0] pc;
  integer b;
  begin
    pn_mdp_index = {SSIT_W{1'b0}};
    for (b = 0; b < PC_W; b = b + 1) pn_mdp_index[b%SSIT_W] = pn_mdp_index[b%SSIT_W] ^ pc[b];
  end
endfunction

function automatic [SSID_W-1:0] pn_mdp_new_ssid;
  input [PC_W-1:0] pc;
  integer b;
  begin
    pn_mdp_new_ssid = {SSID_W{1'b0}};
    for (b = 0; b < PC_W; b = b + 1) pn_mdp_new_ssid[b%SSID_W] = pn_mdp_new_ssid[b%SSID_W] ^ pc[b];
  end
endfunction
