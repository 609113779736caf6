[gold]
read_slang gold/kntb_pkg.sv gold/kntb_tracker_pkg.sv gold/kntb_tracker_room.sv --top kntb_tracker_room
prep -top kntb_tracker_room

[gate]
read_slang gate/kntb_pkg.sv gate/kntb_tracker_pkg.sv gate/kntb_tracker_room.sv --top kntb_tracker_room
prep -top kntb_tracker_room

[strategy sat]
use sat
depth 5
