# kuressaare-mimo reference model
