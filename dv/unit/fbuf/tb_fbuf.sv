// Frame store testbench

module tb_fbuf;

  bit soft_done;
  bit hard_done;
  bit rotator_done;

  tb_fbuf_env #(.HARD(0)) u_soft (.done(soft_done));

  tb_fbuf_env #(.HARD(1)) u_hard (.done(hard_done));

  tb_fbuf_rot u_rotator (.done(rotator_done));

  initial begin
    wait (soft_done && hard_done && rotator_done);
    $display("PASS tb_fbuf");
    $finish;
  end

endmodule
