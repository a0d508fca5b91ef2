// MAC cycles a frame occupies from its deciding cycle: ceil(length / 8) + 4
function automatic [`ALK_TS_DURATION_W-1:0] frame_duration(input [`ALK_LEN_W-1:0] length);
  begin
    frame_duration = {{(`ALK_TS_DURATION_W - `ALK_LEN_W + 3) {1'b0}}, length[`ALK_LEN_W-1:3]}
        + {{(`ALK_TS_DURATION_W - 1) {1'b0}}, (length[2:0] != 3'd0)} + 4;
  end
endfunction
